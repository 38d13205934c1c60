// Assertions on the thread masks, transfers and redirects of sct_converge_core.
module sct_converge_chk
  import sct_pkg::*;
#(
    parameter  int unsigned THREADS = 32,
    parameter  int unsigned WARPS   = 16,
    localparam int unsigned WIDX_W  = (WARPS > 1) ? $clog2(WARPS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [THREADS-1:0] launch_q  [WARPS],
    input logic [THREADS-1:0] group_q   [WARPS],
    input logic [THREADS-1:0] ready_q   [WARPS],
    input logic [THREADS-1:0] cb_wait_q [WARPS],
    input logic [THREADS-1:0] bar_wait_q[WARPS],
    input logic [THREADS-1:0] yielded_q [WARPS],
    input logic [THREADS-1:0] exited_q  [WARPS],

    input logic              init_valid_i,
    input logic [WIDX_W-1:0] init_warp_i,

    input logic                           branch_valid_i,
    input logic                           branch_ready_o,
    input logic       [ WIDX_W-1:0]       branch_warp_i,
    input ctrl_kind_e                     branch_kind_i,
    input word_t                          branch_pc_i,
    input logic       [THREADS-1:0]       branch_mask_i,
    input logic       [THREADS-1:0]       branch_taken_i,
    input logic       [THREADS-1:0][31:0] branch_target_i,
    input logic       [        3:0]       branch_barrier_i,

    input logic               redirect_valid_o,
    input logic [ WIDX_W-1:0] redirect_warp_o,
    input logic [THREADS-1:0] redirect_mask_o,

    input logic              exit_valid_o,
    input logic              finish_valid_o,
    input logic [WIDX_W-1:0] finish_warp_o,
    input logic              bar_valid_o
);

  // A warp with a thread to run gets a group within this many cycles, even behind every other
  // warp's search and a restart.
  localparam int unsigned SELECT_LIMIT = 8 * WARPS + 16;
  localparam int unsigned IDLE_W = $clog2(SELECT_LIMIT + 1);

  // Warps that got a redirect and have not sent their transfer yet.
  logic [WARPS-1:0] running_q;
  logic [WARPS-1:0] finished_q;
  logic             accept;

  assign accept = branch_valid_i && branch_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= '0;
      finished_q <= '0;
    end else begin
      if (redirect_valid_o) running_q[redirect_warp_o] <= 1'b1;
      if (accept) running_q[branch_warp_i] <= 1'b0;
      if (finish_valid_o) finished_q[finish_warp_o] <= 1'b1;
      if (init_valid_i) begin
        running_q[init_warp_i]  <= 1'b0;
        finished_q[init_warp_i] <= 1'b0;
      end
    end
  end

  // MASK CONSERVATION
  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic [THREADS-1:0] overlap;
    logic [THREADS-1:0] covered;

    assign overlap = (group_q[w] & (ready_q[w] | cb_wait_q[w] | bar_wait_q[w] | yielded_q[w] | exited_q[w]))
        | (ready_q[w] & (cb_wait_q[w] | bar_wait_q[w] | yielded_q[w] | exited_q[w]))
        | (cb_wait_q[w] & (bar_wait_q[w] | yielded_q[w] | exited_q[w]))
        | (bar_wait_q[w] & (yielded_q[w] | exited_q[w]))
        | (yielded_q[w] & exited_q[w]);
    assign covered = group_q[w] | ready_q[w] | cb_wait_q[w] | bar_wait_q[w] | yielded_q[w] | exited_q[w];

    assert property (@(posedge clk_i) disable iff (!rst_ni) overlap == '0)
    else $error("converge: thread sets of warp %0d overlap (%h)", w, overlap);

    assert property (@(posedge clk_i) disable iff (!rst_ni) covered == launch_q[w])
    else $error("converge: thread sets of warp %0d do not covered its launch mask", w);
  end

  // SELECTION LATENCY
  for (genvar w = 0; w < WARPS; w++) begin : g_idle
    logic [IDLE_W-1:0] idle_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || group_q[w] != '0 || (ready_q[w] | yielded_q[w]) == '0) idle_q <= '0;
      else if (idle_q != IDLE_W'(SELECT_LIMIT)) idle_q <= idle_q + 1'b1;
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q != IDLE_W'(SELECT_LIMIT))
    else $error("converge: warp %0d has had threads to run but no group for too long", w);
  end

  // TRANSFERS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_valid_i && !branch_ready_o |=> branch_valid_i && $stable(
      {branch_warp_i, branch_kind_i, branch_pc_i, branch_mask_i, branch_taken_i, branch_barrier_i}
  ) && $stable(
      branch_target_i
  ))
  else $error("converge: transfer changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> running_q[branch_warp_i])
  else $error("converge: transfer for warp %0d without a redirect", branch_warp_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> branch_mask_i == group_q[branch_warp_i])
  else $error("converge: transfer mask of warp %0d is not its group", branch_warp_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_valid_i |-> branch_kind_i inside {CTRL_BRANCH, CTRL_JUMP, CTRL_CB_ADD, CTRL_CB_WAIT,
                                               CTRL_YIELD, CTRL_EXIT, CTRL_BAR_SYNC})
  else $error("converge: unknown transfer kind");

  // REDIRECTS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_o |-> !running_q[redirect_warp_o])
  else $error("converge: second redirect for running warp %0d", redirect_warp_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_o |-> redirect_mask_o != '0 && (redirect_mask_o & ~launch_q[redirect_warp_o]) == '0)
  else
    $error("converge: redirect mask of warp %0d is empty or outside its launch", redirect_warp_o);

  // REPORTS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_o |-> exit_valid_o && !finished_q[finish_warp_o])
  else $error("converge: warp %0d finished twice", finish_warp_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(exit_valid_o && bar_valid_o))
  else $error("converge: exit and bar.sync reported together");

  // COVER POINTS
  logic [WARPS-1:0] any_yielded;
  logic [WARPS-1:0] any_cb_wait;
  logic [WARPS-1:0] any_bar_wait;

  for (genvar w = 0; w < WARPS; w++) begin : g_cover
    assign any_yielded[w]  = |yielded_q[w];
    assign any_cb_wait[w]  = |cb_wait_q[w];
    assign any_bar_wait[w] = |bar_wait_q[w];
  end

  c_divergent_branch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      branch_valid_i && branch_ready_o && (branch_kind_i == CTRL_BRANCH) &&
      (branch_taken_i != '0) && (branch_taken_i != branch_mask_i));

  c_threads_yielded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |any_yielded);

  c_threads_at_cb_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |any_cb_wait);

  c_threads_at_bar_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |any_bar_wait);

  c_exit_with_waiters :
  cover property (@(posedge clk_i) disable iff (!rst_ni) exit_valid_o && (|any_cb_wait));

endmodule

bind sct_converge_core sct_converge_chk #(
    .THREADS(THREADS),
    .WARPS  (WARPS)
) u_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .launch_q        (launch_q),
    .group_q         (group_q),
    .ready_q         (ready_q),
    .cb_wait_q       (cb_wait_q),
    .bar_wait_q      (bar_wait_q),
    .yielded_q       (yielded_q),
    .exited_q        (exited_q),
    .init_valid_i    (init_valid_i),
    .init_warp_i     (init_warp_i),
    .branch_valid_i  (branch_valid_i),
    .branch_ready_o  (branch_ready_o),
    .branch_warp_i   (branch_warp_i),
    .branch_kind_i   (branch_kind_i),
    .branch_pc_i     (branch_pc_i),
    .branch_mask_i   (branch_mask_i),
    .branch_taken_i  (branch_taken_i),
    .branch_target_i (branch_target_i),
    .branch_barrier_i(branch_barrier_i),
    .redirect_valid_o(redirect_valid_o),
    .redirect_warp_o (redirect_warp_o),
    .redirect_mask_o (redirect_mask_o),
    .exit_valid_o    (exit_valid_o),
    .finish_valid_o  (finish_valid_o),
    .finish_warp_o   (finish_warp_o),
    .bar_valid_o     (bar_valid_o)
);
