// Sixteen-lane FMA pipe of one partition, binary32 and packed FP16 and BF16.
module sct_fma
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          sct_pipe_if.pipe     pipe,
          sct_wb_if.pipe       wb,
          sct_perf_part_if.fma perf
);

  localparam int unsigned DEPTH = 5;

  typedef enum logic [1:0] {
    OUT_SINGLE  = 2'd0,  // binary32 datapath
    OUT_PACKED  = 2'd1,  // both elements
    OUT_COMPARE = 2'd2,  // one bit per element
    OUT_WIDEN   = 2'd3   // element 0 datapath, widened to binary32
  } out_sel_e;

  typedef struct packed {
    logic       valid;
    logic       beat;
    lwarp_id_t  warp;
    reg_t       rd;
    logic       rd_we;
    lane_mask_t mask;
    out_sel_e   out_sel;
  } stage_t;

  // FLOW CONTROL
  // The whole pipe holds while a joined result waits for the register file.
  logic advance;
  logic accept;

  assign advance = !(wb.valid && !wb.ready);
  assign pipe.ready = rst_ni && advance;
  assign accept = pipe.valid && pipe.ready;
  assign perf.fma_busy = accept;

  // INSTRUCTION FIELDS
  logic [2:0] rm;
  fma_func_e func;
  pk_func_e packed_func;
  logic packed_op;
  logic bf16;
  logic element;
  out_sel_e out_sel;

  assign rm = (pipe.head.uop.rm == RM_DYN) ? pipe.head.fcsr[7:5] : pipe.head.uop.rm;
  assign func = fma_func_e'(pipe.head.uop.func);
  assign packed_func = pk_func_e'(pipe.head.uop.func);
  assign packed_op = pipe.head.uop.func[5];
  assign bf16 = pipe.head.uop.imm[PK_IMM_BF16];
  assign element = pipe.head.uop.imm[PK_IMM_ELEMENT];

  always_comb begin
    if (!packed_op) out_sel = OUT_SINGLE;
    else if (packed_func inside {PK_FEQ, PK_FLT, PK_FLE}) out_sel = OUT_COMPARE;
    else if (packed_func == PK_FCVT_SP) out_sel = OUT_WIDEN;
    else out_sel = OUT_PACKED;
  end

  // STAGE TRACKING
  stage_t stage_q  [DEPTH];
  stage_t stage_in;

  always_comb begin
    stage_in.valid = accept;
    stage_in.beat = pipe.beat;
    stage_in.warp = pipe.head.warp;
    stage_in.rd = pipe.head.uop.rd;
    stage_in.rd_we = pipe.head.uop.rd_we;
    stage_in.mask = pipe.head.mask;
    stage_in.out_sel = out_sel;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < DEPTH; s++) stage_q[s] <= '0;
    end else if (advance) begin
      stage_q[0] <= stage_in;
      for (int s = 1; s < DEPTH; s++) stage_q[s] <= stage_q[s-1];
    end
  end

  // LANES
  // The 16-bit datapaths take their operands through AND gates that only packed instructions
  // open. This keeps their load off the operand inputs, whose paths into the binary32
  // multiplier have little slack. A widening conversion feeds element k to both of them, so
  // that their flags agree.
  pk_func_e half_func;
  stage_t last_stage;
  half_data_t lane_result;
  logic [HALF_LANES-1:0][4:0] lane_flags;

  assign half_func = pk_func_e'(pipe.head.uop.func & {6{packed_op}});
  assign last_stage = stage_q[DEPTH-1];

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_lane
    word_t single_result;
    logic [4:0] single_flags;
    word_t element_result[2];
    logic [4:0] element_flags[2];
    word_t result;
    logic [4:0] flags;
    word_t half_a;
    word_t half_b;
    word_t half_c;

    assign half_a = pipe.a[l] & {32{packed_op}};
    assign half_b = pipe.b[l] & {32{packed_op}};
    assign half_c = pipe.c[l] & {32{packed_op}};

    sct_fma_lane u_lane (
        .clk_i    (clk_i),
        .advance_i(advance),
        .func_i   (func),
        .route_i  (pipe.route),
        .rm_i     (rm),
        .a_i      (pipe.a[l]),
        .b_i      (pipe.b[l]),
        .c_i      (pipe.c[l]),
        .result_o (single_result),
        .flags_o  (single_flags)
    );

    for (genvar e = 0; e < 2; e++) begin : g_element
      logic [15:0] element_a;

      assign element_a = (half_func == PK_FCVT_SP) ? half_a[16*element+:16] : half_a[16*e+:16];

      sct_fma_half u_half (
          .clk_i    (clk_i),
          .advance_i(advance),
          .func_i   (half_func),
          .bf16_i   (bf16),
          .rm_i     (rm),
          .a_i      (element_a),
          .b_i      (half_b[16*e+:16]),
          .c_i      (half_c[16*e+:16]),
          .wide_i   ((e == 0) ? half_a : half_b),
          .result_o (element_result[e]),
          .flags_o  (element_flags[e])
      );
    end

    always_comb begin
      unique case (last_stage.out_sel)
        OUT_SINGLE:  result = single_result;
        OUT_PACKED:  result = {element_result[1][15:0], element_result[0][15:0]};
        OUT_COMPARE: result = {30'd0, element_result[1][0], element_result[0][0]};
        default:     result = element_result[0];
      endcase
      flags = (last_stage.out_sel == OUT_SINGLE) ? single_flags :
          (element_flags[0] | element_flags[1]);
    end

    assign lane_result[l] = result;
    assign lane_flags[l]  = flags;
  end

  // JOIN
  logic [HALF_LANES-1:0] half_mask;
  logic [4:0] half_flags;
  half_data_t low_data_q;
  logic [4:0] low_flags_q;

  assign half_mask = last_stage.beat ? last_stage.mask[WARP_SIZE-1:HALF_LANES] :
      last_stage.mask[HALF_LANES-1:0];

  always_comb begin
    half_flags = '0;
    for (int l = 0; l < HALF_LANES; l++) begin
      if (half_mask[l]) half_flags |= lane_flags[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && last_stage.valid && !last_stage.beat) begin
      low_data_q  <= lane_result;
      low_flags_q <= half_flags;
    end
  end

  // WRITEBACK
  assign wb.valid = last_stage.valid && last_stage.beat;
  assign wb.warp = last_stage.warp;
  assign wb.rd = last_stage.rd;
  assign wb.rd_we = last_stage.rd_we;
  assign wb.mask = last_stage.mask;
  assign wb.whole = 1'b1;
  assign wb.data = {lane_result, low_data_q};
  assign wb.last = 1'b1;
  assign wb.rclass = RETIRE_OTHER;
  assign wb.fflags = low_flags_q | half_flags;
  assign wb.fcsr_we = 1'b0;
  assign wb.fcsr = '0;

endmodule
