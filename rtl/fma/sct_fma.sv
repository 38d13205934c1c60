// Sixteen-lane binary32 FMA pipe of one partition.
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

  typedef struct packed {
    logic       valid;
    logic       beat;
    lwarp_id_t  warp;
    reg_t       rd;
    logic       rd_we;
    lane_mask_t mask;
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

  assign rm   = (pipe.uop.rm == RM_DYN) ? pipe.fcsr[7:5] : pipe.uop.rm;
  assign func = fma_func_e'(pipe.uop.func);

  // STAGE TRACKING
  stage_t stage_q  [DEPTH];
  stage_t stage_in;

  always_comb begin
    stage_in.valid = accept;
    stage_in.beat = pipe.beat;
    stage_in.warp = pipe.warp;
    stage_in.rd = pipe.uop.rd;
    stage_in.rd_we = pipe.uop.rd_we;
    stage_in.mask = pipe.mask;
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
  half_data_t lane_result;
  logic [HALF_LANES-1:0][4:0] lane_flags;

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_lane
    sct_fma_lane u_lane (
        .clk_i    (clk_i),
        .advance_i(advance),
        .func_i   (func),
        .rm_i     (rm),
        .a_i      (pipe.a[l]),
        .b_i      (pipe.b[l]),
        .c_i      (pipe.c[l]),
        .result_o (lane_result[l]),
        .flags_o  (lane_flags[l])
    );
  end

  // JOIN
  stage_t last_stage;
  logic [HALF_LANES-1:0] half_mask;
  logic [4:0] half_flags;
  half_data_t low_data_q;
  logic [4:0] low_flags_q;

  assign last_stage = stage_q[DEPTH-1];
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
