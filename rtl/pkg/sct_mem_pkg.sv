// Types of the memory path between the LSU and the L1D.
package sct_mem_pkg;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned LINE_OFF_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_W = AXI_ADDR_W - LINE_OFF_W;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEATS = LINE_BYTES / BEAT_BYTES;
  localparam int unsigned WORDS = LINE_BYTES / 4;
  localparam int unsigned DMEM_TAG_W = 6;  // load line tag or atomic gather slot
  localparam int unsigned GEN_W = 2;  // launch generation of a warp slot
  localparam int unsigned WAKE_W = 6;
  localparam int unsigned HELD_W = $clog2(2 * NUM_WARPS + 1);  // holds and returned frees

  // A load keeps its load table entry while it is refused. With an entry for every memory
  // instruction that can be unaccepted, a full table always holds an accepted load, which
  // drains, so a load waiting for an entry cannot hold up the replays behind it for ever.
  localparam int unsigned LOAD_ENTRIES = (MEM_SLOTS * NUM_WARPS > 64) ? MEM_SLOTS * NUM_WARPS : 64;

  typedef logic [LINE_W-1:0] line_addr_t;
  typedef logic [DMEM_TAG_W-1:0] dmem_tag_t;
  typedef logic [GEN_W-1:0] gen_t;

  typedef enum logic [1:0] {
    DMEM_LOAD   = 2'd0,
    DMEM_STORE  = 2'd1,
    DMEM_ATOMIC = 2'd2
  } dmem_kind_e;

  // LSU INSTRUCTION
  typedef struct packed {
    logic [PART_W-1:0] part;
    lwarp_id_t         lwarp;
    warp_id_t          warp;
    mem_op_t           mem;
    reg_t              rd;
    logic              rd_we;
    word_t             imm;
    word_t             pc;
    lane_mask_t        mask;
    logic              replay;
    mem_seq_t          seq;
  } lsu_inst_t;

  // One writeback towards a partition's collector.
  typedef struct packed {
    lwarp_id_t     warp;
    reg_t          rd;
    logic          rd_we;
    lane_mask_t    mask;
    logic          whole;
    warp_data_t    data;
    logic          last;
    retire_class_e rclass;
  } lsu_wb_t;

  typedef struct packed {
    warp_id_t   warp;
    lane_mask_t mask;
    word_t      pc;
    cause_e     cause;
  } lsu_trap_t;

  function automatic retire_class_e mem_class(input mem_kind_e kind);
    case (kind)
      MEM_LOAD: return RETIRE_LOAD;
      MEM_STORE: return RETIRE_STORE;
      MEM_AMO, MEM_LR, MEM_SC: return RETIRE_ATOMIC;
      default: return RETIRE_OTHER;
    endcase
  endfunction

endpackage
