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
    input logic o_sent_q
);

  localparam int unsigned COUNT_W = $clog2(MAX_HELD + 2);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Wide values are compared against explicit copies of the previous cycle.
  logic [$bits(
pipe_beat
)+$bits(
lwarp_id_t
)+$bits(
uop_t
)+$bits(
word_t
)+$bits(
lane_mask_t
)+
         2*$bits(
half_data_t
)-1:0] pipe_fields;
  logic [$bits(lwarp_id_t)+$bits(reg_t)+1+$bits(lane_mask_t)+$bits(warp_data_t)+10-1:0] wb_fields;
  logic [$bits(
lwarp_id_t
)+$bits(
ctrl_kind_e
)+$bits(
lane_mask_t
)+$bits(
warp_data_t
)-1:0] branch_fields;

  assign pipe_fields = {pipe_beat, pipe_warp, pipe_uop, pipe_pc, pipe_mask, pipe_a, pipe_b};
  assign wb_fields = {wb_warp, wb_rd, wb_rd_we, wb_mask, wb_data, wb_last, wb_fcsr_we, wb_fcsr};
  assign branch_fields = {branch_warp, branch_kind, branch_taken, branch_target};

  logic                            pipe_held_q;
  logic                            wb_held_q;
  logic                            branch_held_q;
  logic [  $bits(pipe_fields)-1:0] pipe_fields_q;
  logic [    $bits(wb_fields)-1:0] wb_fields_q;
  logic [$bits(branch_fields)-1:0] branch_fields_q;

  always_ff @(posedge clk_i) begin
    pipe_held_q     <= rst_ni && pipe_valid && !pipe_ready;
    wb_held_q       <= rst_ni && wb_valid && !wb_ready;
    branch_held_q   <= rst_ni && branch_valid && !branch_ready;
    pipe_fields_q   <= pipe_fields;
    wb_fields_q     <= wb_fields;
    branch_fields_q <= branch_fields;
  end

  // HANDSHAKES
  a_pipe_held :
  assert property (pipe_held_q |-> pipe_valid && pipe_fields == pipe_fields_q);

  a_wb_held :
  assert property (wb_held_q |-> wb_valid && wb_fields == wb_fields_q);

  a_branch_held :
  assert property (branch_held_q |-> branch_valid && branch_fields == branch_fields_q);

  a_trap_strobe :
  assert property (trap_valid |=> !trap_valid);

  // BEAT ORDER
  logic next_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) next_beat_q <= 1'b0;
    else if (pipe_valid && pipe_ready) next_beat_q <= !pipe_beat;
  end

  a_beat_order :
  assert property (pipe_valid && pipe_ready |-> pipe_beat == next_beat_q);

  // ONE WRITEBACK PER INSTRUCTION
  logic [COUNT_W-1:0] held_q;
  logic               enter;
  logic               leave;

  assign enter = pipe_valid && pipe_ready && pipe_beat;
  assign leave = wb_valid && wb_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= held_q + COUNT_W'(enter) - COUNT_W'(leave);
  end

  a_wb_after_input :
  assert property (leave |-> held_q != '0 || enter);

  a_held_bounded :
  assert property (held_q <= COUNT_W'(MAX_HELD));

  a_wb_last :
  assert property (wb_valid |-> wb_last);

  // A control instruction retires only after its transfer, unless it trapped.
  a_ctrl_order :
  assert property (wb_valid && o_ctrl_q |-> o_sent_q || o_trapped_q);

endmodule

bind sct_alu sct_alu_chk u_sct_alu_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pipe_valid   (pipe.valid),
    .pipe_ready   (pipe.ready),
    .pipe_beat    (pipe.beat),
    .pipe_warp    (pipe.warp),
    .pipe_uop     (pipe.uop),
    .pipe_pc      (pipe.pc),
    .pipe_mask    (pipe.mask),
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
    .o_sent_q     (o_sent_q)
);
