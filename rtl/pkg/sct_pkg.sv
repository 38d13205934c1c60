// Shared ISA, micro-op and transfer types of the core.
package sct_pkg;

  import sct_cfg_pkg::*;

  // SIZES
  localparam int unsigned WARP_SIZE = WARP_LANES;
  localparam int unsigned HALF_LANES = WARP_SIZE / 2;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned NUM_CU = 4;  // collector units per partition
  localparam int unsigned NUM_CB = 16;  // convergence barriers per warp
  localparam int unsigned NUM_CTA_SLOTS = 16;
  localparam int unsigned SB_ENTRIES = 6;
  localparam int unsigned IBUF_DEPTH = 2;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned MAX_THREADS = 1024;
  localparam int unsigned MAX_REGS = 64;
  localparam int unsigned SMEM_GRANULE = 1024;
  localparam int unsigned SMEM_GRANULES = SMEM_BYTES / SMEM_GRANULE;

  localparam int unsigned WARP_W = (NUM_WARPS > 1) ? $clog2(NUM_WARPS) : 1;
  localparam int unsigned LWARP_W = (WARPS_PER_PARTITION > 1) ? $clog2(WARPS_PER_PARTITION) : 1;
  localparam int unsigned PART_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;
  localparam int unsigned GRANULE_W = $clog2(REG_GRANULES);
  localparam int unsigned RF_ROW_W = $clog2(RF_BANK_ROWS);
  localparam int unsigned CTA_SLOT_W = $clog2(NUM_CTA_SLOTS);
  localparam int unsigned CU_W = $clog2(NUM_CU);
  localparam int unsigned SMEM_ADDR_W = $clog2(SMEM_BYTES) + 1;  // holds SMEM_BYTES itself

  // AXI4 MASTER
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned NUM_MSHR = 32;
  localparam int unsigned NUM_REFILL = 4;
  localparam logic [AXI_ID_W-1:0] AXI_ID_REFILL_BASE = 6'd32;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = 6'd0;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [7:0] AXI_LEN_LINE = 8'd3;  // four beats of 32 bytes

  // ATOMIC PORT
  localparam int unsigned ATOM_ID_W = 10;  // {warp slot, lane}, Large width in both builds

  typedef logic [31:0] word_t;
  typedef logic [WARP_SIZE-1:0] lane_mask_t;
  typedef word_t [WARP_SIZE-1:0] warp_data_t;
  typedef word_t [HALF_LANES-1:0] half_data_t;
  typedef logic [WARP_W-1:0] warp_id_t;  // core-wide warp slot
  typedef logic [LWARP_W-1:0] lwarp_id_t;  // warp slot within a partition
  typedef logic [CU_W-1:0] cu_id_t;

  // REGISTERS
  // Integer xn and float fn share slot pair n; fp selects the float half.
  typedef struct packed {
    logic       fp;
    logic [4:0] num;
  } reg_t;

  // PIPES
  typedef enum logic [2:0] {
    PIPE_ALU  = 3'd0,
    PIPE_FMA  = 3'd1,
    PIPE_SFU  = 3'd2,
    PIPE_LSU  = 3'd3,
    PIPE_MMA  = 3'd4,
    PIPE_NONE = 3'd5   // traps at issue, never enters a pipe
  } pipe_e;

  typedef enum logic [5:0] {
    ALU_ADD      = 6'd0,
    ALU_SUB      = 6'd1,
    ALU_SLL      = 6'd2,
    ALU_SLT      = 6'd3,
    ALU_SLTU     = 6'd4,
    ALU_XOR      = 6'd5,
    ALU_SRL      = 6'd6,
    ALU_SRA      = 6'd7,
    ALU_OR       = 6'd8,
    ALU_AND      = 6'd9,
    ALU_LUI      = 6'd10,
    ALU_AUIPC    = 6'd11,
    ALU_MUL      = 6'd12,
    ALU_MULH     = 6'd13,
    ALU_MULHSU   = 6'd14,
    ALU_MULHU    = 6'd15,
    ALU_DIV      = 6'd16,
    ALU_DIVU     = 6'd17,
    ALU_REM      = 6'd18,
    ALU_REMU     = 6'd19,
    ALU_BEQ      = 6'd20,
    ALU_BNE      = 6'd21,
    ALU_BLT      = 6'd22,
    ALU_BGE      = 6'd23,
    ALU_BLTU     = 6'd24,
    ALU_BGEU     = 6'd25,
    ALU_JAL      = 6'd26,
    ALU_JALR     = 6'd27,
    ALU_ID       = 6'd28,  // imm selects the ID
    ALU_VOTE_ALL = 6'd29,
    ALU_VOTE_ANY = 6'd30,
    ALU_VOTE_UNI = 6'd31,
    ALU_BALLOT   = 6'd32,
    ALU_SHFL_IDX = 6'd33,
    ALU_SHFL_UP  = 6'd34,
    ALU_SHFL_DN  = 6'd35,
    ALU_SHFL_XOR = 6'd36,
    ALU_CSRRW    = 6'd37,  // imm[11:0] is the CSR number
    ALU_CSRRS    = 6'd38,
    ALU_CSRRC    = 6'd39,
    ALU_CB_ADD   = 6'd40,  // imm[3:0] is the barrier
    ALU_CB_WAIT  = 6'd41,
    ALU_YIELD    = 6'd42,
    ALU_EXIT     = 6'd43,
    ALU_BAR_SYNC = 6'd44
  } alu_func_e;

  typedef enum logic [5:0] {
    FMA_FMADD    = 6'd0,
    FMA_FMSUB    = 6'd1,
    FMA_FNMSUB   = 6'd2,
    FMA_FNMADD   = 6'd3,
    FMA_FADD     = 6'd4,
    FMA_FSUB     = 6'd5,
    FMA_FMUL     = 6'd6,
    FMA_FSGNJ    = 6'd7,
    FMA_FSGNJN   = 6'd8,
    FMA_FSGNJX   = 6'd9,
    FMA_FMIN     = 6'd10,
    FMA_FMAX     = 6'd11,
    FMA_FCVT_WS  = 6'd12,
    FMA_FCVT_WUS = 6'd13,
    FMA_FCVT_SW  = 6'd14,
    FMA_FCVT_SWU = 6'd15,
    FMA_FMV_XW   = 6'd16,
    FMA_FMV_WX   = 6'd17,
    FMA_FEQ      = 6'd18,
    FMA_FLT      = 6'd19,
    FMA_FLE      = 6'd20,
    FMA_FCLASS   = 6'd21
  } fma_func_e;

  // Multiplier and addend sources of the binary32 FMA datapath
  typedef struct packed {
    logic mul_a;    // rs1 into the multiplier
    logic mul_b;    // rs2 into the multiplier
    logic mul_one;  // 1.0 into the multiplier in place of rs2
    logic add_a;    // rs1 is the addend
    logic add_b;    // rs2 is the addend
    logic add_c;    // rs3 is the addend
  } fma_route_t;

  function automatic fma_route_t fma_route_of(input logic [5:0] func);
    fma_route_t route;
    route = '0;
    case (func)
      FMA_FMADD, FMA_FMSUB, FMA_FNMSUB, FMA_FNMADD: begin
        route.mul_a = 1'b1;
        route.mul_b = 1'b1;
        route.add_c = 1'b1;
      end
      FMA_FADD, FMA_FSUB: begin
        route.mul_a   = 1'b1;
        route.mul_one = 1'b1;
        route.add_b   = 1'b1;
      end
      FMA_FMUL: begin
        route.mul_a = 1'b1;
        route.mul_b = 1'b1;
      end
      default: route.add_a = 1'b1;
    endcase
    return route;
  endfunction

  // Packed FP16 and BF16 operations of the FMA pipe. Bit 5 marks them, and the micro-op's imm
  // carries the format and the element that a widening conversion takes.
  typedef enum logic [5:0] {
    PK_FMADD   = 6'd32,
    PK_FMSUB   = 6'd33,
    PK_FNMSUB  = 6'd34,
    PK_FNMADD  = 6'd35,
    PK_FADD    = 6'd36,
    PK_FSUB    = 6'd37,
    PK_FMUL    = 6'd38,
    PK_FSGNJ   = 6'd39,
    PK_FSGNJN  = 6'd40,
    PK_FSGNJX  = 6'd41,
    PK_FMIN    = 6'd42,
    PK_FMAX    = 6'd43,
    PK_FCVT_PS = 6'd44,  // two binary32 values to one packed register
    PK_FCVT_SP = 6'd45,  // one element to binary32
    PK_FEQ     = 6'd46,
    PK_FLT     = 6'd47,
    PK_FLE     = 6'd48
  } pk_func_e;

  localparam int unsigned PK_IMM_BF16 = 0;
  localparam int unsigned PK_IMM_ELEMENT = 1;

  // Matrix multiply-accumulate fields of the micro-op's imm
  localparam int unsigned MMA_IMM_BF16 = 0;
  localparam int unsigned MMA_IMM_HALF = 1;  // rows 4 to 7 of A

  typedef enum logic [5:0] {
    SFU_FDIV  = 6'd0,
    SFU_FSQRT = 6'd1,
    SFU_RCP   = 6'd2,
    SFU_RSQ   = 6'd3,
    SFU_EXP2  = 6'd4,
    SFU_LOG2  = 6'd5,
    SFU_SIN   = 6'd6,
    SFU_COS   = 6'd7
  } sfu_func_e;

  // MEMORY OPERATIONS
  typedef enum logic [2:0] {
    MEM_LOAD  = 3'd0,
    MEM_STORE = 3'd1,
    MEM_AMO   = 3'd2,
    MEM_LR    = 3'd3,
    MEM_SC    = 3'd4,
    MEM_FENCE = 3'd5
  } mem_kind_e;

  typedef enum logic [1:0] {
    SIZE_BYTE = 2'd0,
    SIZE_HALF = 2'd1,
    SIZE_WORD = 2'd2
  } mem_size_e;

  // Also the op code of the atomic port.
  typedef enum logic [3:0] {
    AMO_LR   = 4'd0,
    AMO_SC   = 4'd1,
    AMO_SWAP = 4'd2,
    AMO_ADD  = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_AND  = 4'd5,
    AMO_OR   = 4'd6,
    AMO_MIN  = 4'd7,
    AMO_MAX  = 4'd8,
    AMO_MINU = 4'd9,
    AMO_MAXU = 4'd10
  } amo_op_e;

  typedef struct packed {
    logic      shared;
    mem_kind_e kind;
    mem_size_e size;
    logic      sign_ext;
    amo_op_e   amo;
    logic      aq;
    logic      rl;
  } mem_op_t;

  // TRAP CAUSES
  typedef enum logic [3:0] {
    CAUSE_NONE             = 4'd0,
    CAUSE_ILLEGAL_INSN     = 4'd1,
    CAUSE_ILLEGAL_REG      = 4'd2,
    CAUSE_FETCH_MISALIGNED = 4'd3,
    CAUSE_FETCH_FAULT      = 4'd4,
    CAUSE_LOAD_MISALIGNED  = 4'd5,
    CAUSE_STORE_MISALIGNED = 4'd6,
    CAUSE_LOAD_FAULT       = 4'd7,
    CAUSE_STORE_FAULT      = 4'd8,
    CAUSE_ATOMIC_FAULT     = 4'd9,
    CAUSE_SHARED_RANGE     = 4'd10,
    CAUSE_ECALL            = 4'd11,
    CAUSE_EBREAK           = 4'd12,
    CAUSE_LAUNCH_INVALID   = 4'd13,
    CAUSE_LAUNCH_NO_FIT    = 4'd14
  } cause_e;

  typedef enum logic [1:0] {
    DONE_OK     = 2'd0,
    DONE_TRAP   = 2'd1,
    DONE_REJECT = 2'd2
  } done_status_e;

  // MICRO-OP
  typedef struct packed {
    pipe_e      pipe;
    logic [5:0] func;
    reg_t       rd;
    logic       rd_we;
    reg_t       rs1;
    logic       rs1_re;
    reg_t       rs2;
    logic       rs2_re;
    reg_t       rs3;
    logic       rs3_re;
    word_t      imm;
    logic       use_imm;  // operand b is imm
    logic [2:0] rm;       // 3'b111 takes frm from fcsr
    logic       ctrl;     // fetch halts after it
    logic       serial;   // issues into an empty warp and holds the next
    mem_op_t    mem;
    cause_e     trap;     // reported at issue when not CAUSE_NONE
  } uop_t;

  typedef struct packed {
    uop_t       uop;
    word_t      pc;
    lane_mask_t mask;
  } ibuf_entry_t;

  // A collected instruction as a pipe takes it, but for its operands
  typedef struct packed {
    lwarp_id_t  warp;
    uop_t       uop;
    word_t      pc;
    lane_mask_t mask;
    logic       replay;
    logic [7:0] fcsr;
  } pipe_head_t;

  // CONTROL RESOLUTION
  typedef enum logic [2:0] {
    CTRL_BRANCH   = 3'd0,
    CTRL_JUMP     = 3'd1,  // JAL and JALR
    CTRL_CB_ADD   = 3'd2,
    CTRL_CB_WAIT  = 3'd3,
    CTRL_YIELD    = 3'd4,
    CTRL_EXIT     = 3'd5,
    CTRL_BAR_SYNC = 3'd6
  } ctrl_kind_e;

  // Class of a retiring instruction, for the memory holds.
  typedef enum logic [1:0] {
    RETIRE_OTHER  = 2'd0,
    RETIRE_LOAD   = 2'd1,
    RETIRE_STORE  = 2'd2,
    RETIRE_ATOMIC = 2'd3
  } retire_class_e;

  // Resource a refused memory instruction waits for.
  typedef enum logic [2:0] {
    WAIT_MSHR   = 3'd0,  // MSHR, miss queue or pending-request table
    WAIT_WTRACK = 3'd1,  // write tracker
    WAIT_ORDER  = 3'd2,  // same-line ordering hold
    WAIT_BANK   = 3'd3,  // shared-memory bank
    WAIT_PORT   = 3'd4,  // atomic queue of the L1D
    WAIT_BEHIND = 3'd5,  // an older memory instruction of the warp is not accepted
    WAIT_SLOT   = 3'd6   // atomic slot of the LSU
  } wait_res_e;
  localparam int unsigned NUM_WAIT_RES = 7;

  // MEMORY SEQUENCE
  localparam int unsigned MEM_SLOTS = 4;  // memory instructions per warp before acceptance
  localparam int unsigned MEM_SEQ_W = 3;
  localparam int unsigned MEM_SLOT_W = $clog2(MEM_SLOTS);
  typedef logic [MEM_SEQ_W-1:0] mem_seq_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MEM_SLOT_W-1:0] mem_slot_of(input mem_seq_t seq);
    return seq[MEM_SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A is older than B when B is ahead of it by 1 to MEM_SLOTS - 1.
  function automatic logic seq_older(input mem_seq_t a, input mem_seq_t b);
    mem_seq_t ahead;
    ahead = b - a;
    return (ahead != '0) && (ahead < mem_seq_t'(MEM_SLOTS));
  endfunction

  // LAUNCH AND CONTEXT
  typedef struct packed {
    word_t       pc;
    word_t       cta;
    logic [10:0] threads;     // 1..1024
    logic [6:0]  regs;        // 8..64, multiple of 8
    logic [16:0] smem_bytes;
    word_t       param;
  } launch_t;

  typedef struct packed {
    word_t                  cta;          // CTA index
    logic [10:0]            cta_threads;
    logic [4:0]             warp_in_cta;
    word_t                  param;
    logic [SMEM_ADDR_W-1:0] smem_base;
    logic [SMEM_ADDR_W-1:0] smem_bytes;
    logic [6:0]             regs;
    logic [GRANULE_W-1:0]   reg_base;
    logic [CTA_SLOT_W-1:0]  cta_slot;
    lane_mask_t             launch_mask;
  } warp_ctx_t;

  typedef struct packed {
    word_t        cta;
    done_status_e status;
    logic [4:0]   warp;    // warp index within the CTA
    lane_mask_t   mask;
    word_t        pc;
    cause_e       cause;
  } done_t;

  // CSR NUMBERS
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;

  // ID READ SELECTORS
  localparam logic [11:0] ID_LANE = 12'd0;
  localparam logic [11:0] ID_THREAD = 12'd1;
  localparam logic [11:0] ID_WARP = 12'd2;
  localparam logic [11:0] ID_CTA = 12'd3;
  localparam logic [11:0] ID_CTA_SIZE = 12'd4;
  localparam logic [11:0] ID_PARAM = 12'd5;
  localparam logic [11:0] ID_NUM_WARPS = 12'd6;

  // WARP SLOT PLACEMENT
  // Slot w lives in partition w mod NUM_PARTITIONS at local index w / NUM_PARTITIONS.
  function automatic logic [PART_W-1:0] part_of(input warp_id_t warp);
    if (NUM_PARTITIONS > 1) return PART_W'(warp[0]);
    else return '0;
  endfunction

  function automatic lwarp_id_t local_of(input warp_id_t warp);
    if (NUM_PARTITIONS > 1) return lwarp_id_t'(warp >> 1);
    else return lwarp_id_t'(warp);
  endfunction

  function automatic warp_id_t global_of(input int unsigned part, input lwarp_id_t lwarp);
    return warp_id_t'(int'(lwarp) * NUM_PARTITIONS + part);
  endfunction

endpackage
