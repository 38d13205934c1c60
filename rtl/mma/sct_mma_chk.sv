// Handshake, order, rate and trap assertions of the matrix pipe.
module sct_mma_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION = 0,
    parameter int unsigned MAX_IN_FLIGHT = 3  // six stages hold three instructions
) (
    input logic clk_i,
    input logic rst_ni,

    // PIPE INPUT
    input logic             pipe_valid,
    input logic             pipe_ready,
    input lwarp_id_t        pipe_warp,
    input uop_t             pipe_uop,
    input word_t            pipe_pc,
    input lane_mask_t       pipe_mask,
    input logic       [7:0] pipe_fcsr,
    input warp_data_t       pipe_a,
    input warp_data_t       pipe_b,
    input warp_data_t       pipe_c,

    // WRITEBACK
    input logic             wb_valid,
    input logic             wb_ready,
    input lwarp_id_t        wb_warp,
    input reg_t             wb_rd,
    input logic             wb_rd_we,
    input lane_mask_t       wb_mask,
    input logic             wb_whole,
    input warp_data_t       wb_data,
    input logic             wb_last,
    input logic       [4:0] wb_fflags,
    input logic             wb_fcsr_we,

    // TRAP AND COUNTER
    input logic       trap_valid,
    input warp_id_t   trap_warp,
    input lane_mask_t trap_mask,
    input word_t      trap_pc,
    input cause_e     trap_cause,
    input logic       busy
);

  localparam int unsigned QUEUE_DEPTH = MAX_IN_FLIGHT + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    lwarp_id_t  warp;
    reg_t       rd;
    word_t      pc;
    lane_mask_t mask;
  } expect_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic pipe_fire;
  logic wb_fire;

  assign pipe_fire = pipe_valid && pipe_ready;
  assign wb_fire   = wb_valid && wb_ready;

  // INSTRUCTIONS IN FLIGHT
  expect_t                   queue_q      [QUEUE_DEPTH];
  logic        [QUEUE_W-1:0] head_q;
  logic        [QUEUE_W-1:0] tail_q;
  int unsigned               in_flight_q;
  expect_t                   head;
  logic                      head_trapped;

  assign head = queue_q[head_q];
  assign head_trapped = head.mask != '1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      in_flight_q <= 0;
    end else begin
      if (pipe_fire) begin
        queue_q[tail_q] <= '{warp: pipe_warp, rd: pipe_uop.rd, pc: pipe_pc, mask: pipe_mask};
        tail_q <= (tail_q == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
      if (wb_fire) head_q <= (head_q == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : head_q + 1'b1;
      in_flight_q <= in_flight_q + (pipe_fire ? 1 : 0) - (wb_fire ? 1 : 0);
    end
  end

  logic fire_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fire_q <= 1'b0;
    else fire_q <= pipe_fire;
  end

  // INPUT HANDSHAKE
  a_pipe_hold :
  assert property (pipe_valid && !pipe_ready |=> pipe_valid)
  else $error("pipe valid dropped before ready");

  a_pipe_stable :
  assert property (pipe_valid && !pipe_ready |=> $stable(
      {pipe_warp, pipe_uop, pipe_pc, pipe_mask, pipe_fcsr, pipe_a, pipe_b, pipe_c}
  ))
  else $error("pipe payload changed before ready");

  a_no_accept_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> !pipe_ready)
  else $error("pipe ready in reset");

  a_one_per_two_cycles :
  assert property (pipe_fire |=> !pipe_ready)
  else $error("pipe ready in two cycles in a row");

  // BUSY STROBE
  a_busy :
  assert property (busy == (pipe_fire || fire_q))
  else $error("busy strobe is not the cycle of acceptance and the next");

  // WRITEBACK HANDSHAKE
  a_wb_hold :
  assert property (wb_valid && !wb_ready |=> wb_valid)
  else $error("writeback valid dropped before ready");

  a_wb_stable :
  assert property (wb_valid && !wb_ready |=> $stable(
      {wb_warp, wb_rd, wb_rd_we, wb_mask, wb_data, wb_fflags}
  ))
  else $error("writeback payload changed before ready");

  a_wb_fixed :
  assert property (wb_valid |-> wb_last && wb_whole && !wb_fcsr_we)
  else $error("writeback fields not fixed");

  // ORDER AND COUNT
  a_no_extra_wb :
  assert property (wb_valid |-> in_flight_q != 0)
  else $error("writeback with no instruction in flight");

  a_in_flight_bound :
  assert property (in_flight_q <= MAX_IN_FLIGHT)
  else $error("more instructions in flight than the pipe holds");

  a_wb_order :
  assert property (wb_valid |-> wb_warp == head.warp && wb_rd == head.rd)
  else $error("writeback out of order");

  a_wb_result :
  assert property (wb_valid && !head_trapped |-> wb_rd_we && wb_mask == '1)
  else $error("executed instruction without its register write");

  // TRAP
  a_wb_trapped :
  assert property (wb_valid && head_trapped |-> !wb_rd_we && wb_mask == '0 && wb_fflags == '0)
  else $error("trapping instruction writes");

  a_trap_at_take :
  assert property (wb_fire && head_trapped |-> trap_valid)
  else $error("trap not reported when its writeback is taken");

  a_trap_once :
  assert property (trap_valid |-> wb_fire && head_trapped)
  else $error("trap reported outside the take of its writeback");

  a_trap_fields :
  assert property (trap_valid |-> trap_warp == global_of(
      PARTITION, head.warp
  ) && trap_mask == head.mask && trap_pc == head.pc && trap_cause == CAUSE_ILLEGAL_INSN)
  else $error("trap report fields");

  // COVER POINTS
  c_back_to_back :
  cover property (pipe_fire ##2 pipe_fire);

  c_wb_held :
  cover property (wb_valid && !wb_ready ##1 wb_fire);

  c_full :
  cover property (in_flight_q == MAX_IN_FLIGHT);

  c_trap :
  cover property (trap_valid);

  c_trap_held :
  cover property (wb_valid && head_trapped && !wb_ready);

endmodule

bind sct_mma sct_mma_chk #(
    .PARTITION(PARTITION)
) u_mma_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pipe_valid(pipe.valid),
    .pipe_ready(pipe.ready),
    .pipe_warp (pipe.head.warp),
    .pipe_uop  (pipe.head.uop),
    .pipe_pc   (pipe.head.pc),
    .pipe_mask (pipe.head.mask),
    .pipe_fcsr (pipe.head.fcsr),
    .pipe_a    (pipe.a),
    .pipe_b    (pipe.b),
    .pipe_c    (pipe.c),
    .wb_valid  (wb.valid),
    .wb_ready  (wb.ready),
    .wb_warp   (wb.warp),
    .wb_rd     (wb.rd),
    .wb_rd_we  (wb.rd_we),
    .wb_mask   (wb.mask),
    .wb_whole  (wb.whole),
    .wb_data   (wb.data),
    .wb_last   (wb.last),
    .wb_fflags (wb.fflags),
    .wb_fcsr_we(wb.fcsr_we),
    .trap_valid(trap.valid),
    .trap_warp (trap.warp),
    .trap_mask (trap.mask),
    .trap_pc   (trap.pc),
    .trap_cause(trap.cause),
    .busy      (perf.mma_busy)
);
