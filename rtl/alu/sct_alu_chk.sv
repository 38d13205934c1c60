// Assertions on the integer pipe's handshakes, bound into every sct_alu.
module sct_alu_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned MAX_HELD = 8  // instructions between input and writeback
) (
    input logic clk_i,
    input logic rst_ni,

    // PIPE INPUT
    input logic       pipe_valid,
    input logic       pipe_ready,
    input logic       pipe_beat,
    input lwarp_id_t  pipe_warp,
    input uop_t       pipe_uop,
    input word_t      pipe_pc,
    input lane_mask_t pipe_mask,
    input half_data_t pipe_a,
    input half_data_t pipe_b,

    // WRITEBACK
    input logic             wb_valid,
    input logic             wb_ready,
    input lwarp_id_t        wb_warp,
    input reg_t             wb_rd,
    input logic             wb_rd_we,
    input lane_mask_t       wb_mask,
    input warp_data_t       wb_data,
    input logic             wb_last,
    input logic             wb_fcsr_we,
    input logic       [7:0] wb_fcsr,

    // BRANCH
    input logic       branch_valid,
    input logic       branch_ready,
    input lwarp_id_t  branch_warp,
    input ctrl_kind_e branch_kind,
    input lane_mask_t branch_taken,
    input warp_data_t branch_target,

    input logic trap_valid,
    input logic o_ctrl_q,
    input logic o_trapped_q,
    input logic o_sent_q,
    input logic div_take
);

  localparam int unsigned MAX_DIVIDES = 3;  // one in the divider, two queued

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // HANDSHAKES
  logic        open;
  int unsigned in_flight;

  sct_pipe_chk #(
      .PIPE_W($bits({pipe_warp, pipe_uop, pipe_pc, pipe_mask, pipe_a, pipe_b})),
      .WB_W($bits({wb_warp, wb_rd, wb_rd_we, wb_mask, wb_data, wb_fcsr_we, wb_fcsr})),
      .MAX_IN_FLIGHT(MAX_HELD)
  ) u_pipe_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pipe_valid (pipe_valid),
      .pipe_ready (pipe_ready),
      .pipe_beat  (pipe_beat),
      .pipe_fields({pipe_warp, pipe_uop, pipe_pc, pipe_mask, pipe_a, pipe_b}),
      .wb_valid   (wb_valid),
      .wb_ready   (wb_ready),
      .wb_last    (wb_last),
      .wb_fields  ({wb_warp, wb_rd, wb_rd_we, wb_mask, wb_data, wb_fcsr_we, wb_fcsr}),
      .open_o     (open),
      .in_flight_o(in_flight)
  );

  // Wide values are compared against explicit copies of the previous cycle.
  logic [$bits(
lwarp_id_t
)+$bits(
ctrl_kind_e
)+$bits(
lane_mask_t
)+$bits(
warp_data_t
)-1:0] branch_fields;
  logic branch_held_q;
  logic [$bits(branch_fields)-1:0] branch_fields_q;

  assign branch_fields = {branch_warp, branch_kind, branch_taken, branch_target};

  always_ff @(posedge clk_i) begin
    branch_held_q   <= rst_ni && branch_valid && !branch_ready;
    branch_fields_q <= branch_fields;
  end

  a_branch_held :
  assert property (branch_held_q |-> branch_valid && branch_fields == branch_fields_q);

  a_trap_strobe :
  assert property (trap_valid |=> !trap_valid);

  // Misaligned jump reported at take
  a_trap_at_retire :
  assert property (trap_valid == (wb_valid && wb_ready && wb_last && o_trapped_q));

  a_trap_no_write :
  assert property (wb_valid && o_trapped_q |-> !wb_rd_we);

  // A control instruction retires only after its transfer, unless it trapped.
  a_ctrl_order :
  assert property (wb_valid && o_ctrl_q |-> o_sent_q || o_trapped_q);

  // DIVIDES
  alu_func_e                    func;
  logic                         fire;
  logic                         divide;
  logic                         signed_divide;
  int unsigned                  divides_q;
  logic        [HALF_LANES-1:0] active;
  logic        [HALF_LANES-1:0] by_zero;
  logic        [HALF_LANES-1:0] overflow;

  assign func = alu_func_e'(pipe_uop.func);
  assign fire = pipe_valid && pipe_ready;
  assign divide = func inside {ALU_DIV, ALU_DIVU, ALU_REM, ALU_REMU};
  assign signed_divide = func inside {ALU_DIV, ALU_REM};
  assign active = pipe_beat ? pipe_mask[WARP_SIZE-1:HALF_LANES] : pipe_mask[HALF_LANES-1:0];

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_lane
    assign by_zero[l]  = pipe_b[l] == '0;
    assign overflow[l] = pipe_a[l] == 32'h8000_0000 && pipe_b[l] == '1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) divides_q <= 0;
    else divides_q <= divides_q + ((fire && pipe_beat && divide) ? 1 : 0) - (div_take ? 1 : 0);
  end

  a_divides_bounded :
  assert property (divides_q <= MAX_DIVIDES)
  else $error("more divides outstanding than the divider and its queue hold");

  // The divide credit at issue leaves a queue entry for every divide that arrives.
  a_divide_never_waits :
  assert property (pipe_valid && divide |-> pipe_ready)
  else $error("divide waits at the ALU input");

  // COVER POINTS
  c_vote_all :
  cover property (fire && func == ALU_VOTE_ALL);

  c_vote_any :
  cover property (fire && func == ALU_VOTE_ANY);

  c_vote_uniform :
  cover property (fire && func == ALU_VOTE_UNI);

  c_ballot :
  cover property (fire && func == ALU_BALLOT);

  c_shuffle_index :
  cover property (fire && func == ALU_SHFL_IDX);

  c_shuffle_up :
  cover property (fire && func == ALU_SHFL_UP);

  c_shuffle_down :
  cover property (fire && func == ALU_SHFL_DN);

  c_shuffle_xor :
  cover property (fire && func == ALU_SHFL_XOR);

  c_divides_full :
  cover property (divides_q == MAX_DIVIDES);

  c_divide_by_zero :
  cover property (fire && divide && |(active & by_zero));

  c_divide_overflow :
  cover property (fire && signed_divide && |(active & overflow));

endmodule

bind sct_alu sct_alu_chk u_sct_alu_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pipe_valid   (pipe.valid),
    .pipe_ready   (pipe.ready),
    .pipe_beat    (pipe.beat),
    .pipe_warp    (pipe.head.warp),
    .pipe_uop     (pipe.head.uop),
    .pipe_pc      (pipe.head.pc),
    .pipe_mask    (pipe.head.mask),
    .pipe_a       (pipe.a),
    .pipe_b       (pipe.b),
    .wb_valid     (wb.valid),
    .wb_ready     (wb.ready),
    .wb_warp      (wb.warp),
    .wb_rd        (wb.rd),
    .wb_rd_we     (wb.rd_we),
    .wb_mask      (wb.mask),
    .wb_data      (wb.data),
    .wb_last      (wb.last),
    .wb_fcsr_we   (wb.fcsr_we),
    .wb_fcsr      (wb.fcsr),
    .branch_valid (branch.valid),
    .branch_ready (branch.ready),
    .branch_warp  (branch.warp),
    .branch_kind  (branch.kind),
    .branch_taken (branch.taken),
    .branch_target(branch.target),
    .trap_valid   (trap.valid),
    .o_ctrl_q     (o_ctrl_q),
    .o_trapped_q  (o_trapped_q),
    .o_sent_q     (o_sent_q),
    .div_take     (div_take)
);
