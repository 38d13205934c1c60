// Matrix multiply-accumulate pipe of one partition.
module sct_mma
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input logic                clk_i,
    input logic                rst_ni,
          sct_mma_if.pipe      pipe,
          sct_wb_if.pipe       wb,
          sct_trap_if.source   trap,
          sct_perf_part_if.mma perf
);

  localparam int unsigned DEPTH = 6;
  localparam int unsigned UNITS = HALF_LANES;
  localparam int unsigned TILE_COLUMNS = 8;
  localparam int unsigned WORDS_PER_ROW = 4;  // eight 16-bit elements

  typedef struct packed {
    logic       valid;
    logic       beat;
    logic       trapped;
    lwarp_id_t  warp;
    reg_t       rd;
    word_t      pc;
    lane_mask_t mask;
  } stage_t;

  // FLOW CONTROL
  // The sources stay in the collector's staging register for both beats, and the instruction
  // is taken with the second one.
  logic advance;
  logic enter;
  logic accept;
  logic beat_q;
  logic accepted_q;

  assign advance = !(wb.valid && !wb.ready);
  assign enter = rst_ni && pipe.valid && advance;
  assign pipe.ready = rst_ni && advance && beat_q;
  assign accept = pipe.valid && pipe.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q     <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (enter) beat_q <= !beat_q;
      accepted_q <= accept;
    end
  end

  // BUSY STROBE
  // Two cycles per instruction, from its acceptance, so the first beat (computed before the
  // instruction is taken) is counted in the cycle after the second.
  assign perf.mma_busy = accept || accepted_q;

  // INSTRUCTION FIELDS
  logic [2:0] rm;
  logic bf16;
  logic half;

  assign rm   = (pipe.head.uop.rm == RM_DYN) ? pipe.head.fcsr[7:5] : pipe.head.uop.rm;
  assign bf16 = pipe.head.uop.imm[MMA_IMM_BF16];
  assign half = pipe.head.uop.imm[MMA_IMM_HALF];

  // STAGE TRACKING
  stage_t stage_q[DEPTH];
  stage_t stage_in;
  stage_t last_stage;

  always_comb begin
    stage_in.valid = enter;
    stage_in.beat = beat_q;
    stage_in.trapped = pipe.head.mask != '1;
    stage_in.warp = pipe.head.warp;
    stage_in.rd = pipe.head.uop.rd;
    stage_in.pc = pipe.head.pc;
    stage_in.mask = pipe.head.mask;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < DEPTH; s++) stage_q[s] <= '0;
    end else if (advance) begin
      stage_q[0] <= stage_in;
      for (int s = 1; s < DEPTH; s++) stage_q[s] <= stage_q[s-1];
    end
  end

  assign last_stage = stage_q[DEPTH-1];

  // DOT-PRODUCT UNITS
  // Unit u computes output u in beat 0 and u + 16 in beat 1, so its column of B is the same in
  // both beats and only its row of A and its word of C change.
  half_data_t unit_result;
  logic [UNITS-1:0][4:0] unit_flags;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic [2:0] row;
    logic [7:0][15:0] a_row;
    logic [7:0][15:0] b_column;
    word_t c_word;

    assign row = {half, beat_q, 1'(u / TILE_COLUMNS)};

    for (genvar w = 0; w < WORDS_PER_ROW; w++) begin : g_word
      assign a_row[2*w+:2] = pipe.a[WORDS_PER_ROW*row+w];
      assign b_column[2*w+:2] = pipe.b[WORDS_PER_ROW*(u%TILE_COLUMNS)+w];
    end

    assign c_word = beat_q ? pipe.c[u+UNITS] : pipe.c[u];

    sct_mma_dot u_dot (
        .clk_i    (clk_i),
        .advance_i(advance),
        .bf16_i   (bf16),
        .rm_i     (rm),
        .a_i      (a_row),
        .b_i      (b_column),
        .c_i      (c_word),
        .result_o (unit_result[u]),
        .flags_o  (unit_flags[u])
    );
  end

  // JOIN
  logic [4:0] beat_flags;
  half_data_t low_data_q;
  logic [4:0] low_flags_q;

  always_comb begin
    beat_flags = '0;
    for (int u = 0; u < UNITS; u++) beat_flags |= unit_flags[u];
  end

  always_ff @(posedge clk_i) begin
    if (advance && last_stage.valid && !last_stage.beat) begin
      low_data_q  <= unit_result;
      low_flags_q <= beat_flags;
    end
  end

  // WRITEBACK
  assign wb.valid = last_stage.valid && last_stage.beat;
  assign wb.warp = last_stage.warp;
  assign wb.rd = last_stage.rd;
  assign wb.rd_we = !last_stage.trapped;
  assign wb.mask = last_stage.trapped ? '0 : '1;
  assign wb.whole = 1'b1;
  assign wb.data = {unit_result, low_data_q};
  assign wb.last = 1'b1;
  assign wb.rclass = RETIRE_OTHER;
  assign wb.fflags = last_stage.trapped ? '0 : (low_flags_q | beat_flags);
  assign wb.fcsr_we = 1'b0;
  assign wb.fcsr = '0;

  // WARP-WIDE TRAP
  // Reported in the cycle the collector takes the writeback, which is its retirement.
  assign trap.valid = wb.valid && wb.ready && last_stage.trapped;
  assign trap.warp  = global_of(PARTITION, last_stage.warp);
  assign trap.mask  = last_stage.mask;
  assign trap.pc    = last_stage.pc;
  assign trap.cause = CAUSE_ILLEGAL_INSN;

endmodule
