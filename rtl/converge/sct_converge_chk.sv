// Assertions on the thread masks, transfers and redirects of sct_converge_core.
module sct_converge_chk
  import sct_pkg::*;
#(
    parameter  int unsigned THREADS = 32,
    parameter  int unsigned WARPS    = 16,
    parameter  int unsigned BARRIERS = 16,
    localparam int unsigned WIDX_W   = (WARPS > 1) ? $clog2(WARPS) : 1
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

    input logic [BARRIERS-1:0][THREADS-1:0] part_q  [WARPS],
    input logic [BARRIERS-1:0][THREADS-1:0] arrive_q[WARPS],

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
    input logic              bar_valid_o,

    input logic       [        15:0]       backward_q      [WARPS],
    input logic       [   WARPS-1:0]       redirect_pend_q,
    input logic       [   WARPS-1:0]       select_req_q,
    input logic       [   WARPS-1:0]       select_busy_q,
    input logic       [   WARPS-1:0]       select_stale_q,
    input logic                            x_valid_q,
    input logic       [  WIDX_W-1:0]       x_warp_q,
    input ctrl_kind_e                      x_kind_q,
    input logic       [ THREADS-1:0]       x_group_q,
    input logic       [ THREADS-1:0][31:0] x_next_q,
    input logic       [ THREADS-1:0]       x_back_q,
    input word_t                           x_lead_pc_q,
    input logic       [   WARPS-1:0]       x_onehot_q,
    input logic       [BARRIERS-1:0]       x_bar_onehot_q,
    input logic                            x_uniform_q,
    input logic       [        15:0]       x_count_q,
    input logic                            x_wait_release_q,
    input logic                            x_finish_q,
    input logic       [ THREADS-1:0]       x_part_new_q,
    input logic       [ THREADS-1:0]       x_arrive_new_q,
    input logic       [ THREADS-1:0]       x_cb_arrived_q,
    input logic       [ THREADS-1:0]       x_exit_exited_q,
    input logic       [ THREADS-1:0]       x_unblock_q,
    input logic       [BARRIERS-1:0]       x_exit_release_q,
    input logic                            x_backward,
    input logic                            x_effect,
    input logic       [        15:0]       yield_limit_i,

    // Search stages, oldest last
    input logic [       3:0] stage_valid,
    input logic [WIDX_W-1:0] stage_warp      [4],
    input logic [       3:0] stage_from_yield
);

  // A warp with a thread to run gets a group within this many cycles, even behind every other
  // warp's search and a restart.
  localparam int unsigned SELECT_LIMIT = 8 * WARPS + 16;
  localparam int unsigned IDLE_W = $clog2(SELECT_LIMIT + 1);

  // Warps that got a redirect and have not sent their transfer yet.
  logic [  WARPS-1:0] running_q;
  logic [THREADS-1:0] run_mask_q  [WARPS];
  logic [  WARPS-1:0] launched_q;
  logic [  WARPS-1:0] finished_q;
  logic               hold_q;
  logic [ WIDX_W-1:0] hold_warp_q;
  logic               accept;

  assign accept = branch_valid_i && branch_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= '0;
      launched_q <= '0;
      finished_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      if (redirect_valid_o) begin
        running_q[redirect_warp_o]  <= 1'b1;
        run_mask_q[redirect_warp_o] <= redirect_mask_o;
      end
      if (accept) running_q[branch_warp_i] <= 1'b0;
      if (finish_valid_o) finished_q[finish_warp_o] <= 1'b1;
      if (init_valid_i) begin
        running_q[init_warp_i]  <= 1'b0;
        launched_q[init_warp_i] <= 1'b1;
        finished_q[init_warp_i] <= 1'b0;
      end
      hold_q <= branch_valid_i && !branch_ready_o;
    end
    hold_warp_q <= branch_warp_i;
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

  // RUNNING WARPS
  // A running warp's group is the mask of its redirect, and its transfer is not yet held.
  for (genvar w = 0; w < WARPS; w++) begin : g_running
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running_q[w] |-> group_q[w] == run_mask_q[w] && group_q[w] != '0)
    else $error("converge: group of running warp %0d is not its redirect mask", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running_q[w] |-> !redirect_pend_q[w] && !select_busy_q[w])
    else $error("converge: running warp %0d has a redirect or a search pending", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        x_valid_q && x_warp_q == WIDX_W'(w) |-> !running_q[w] && !redirect_pend_q[w])
    else $error("converge: held transfer of warp %0d overlaps a redirect", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni) launch_q[w] != '0 |-> launched_q[w])
    else $error("converge: warp %0d has a launch mask without a launch", w);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_q |-> group_q[x_warp_q] != '0)
  else $error("converge: held transfer of warp %0d has no group", x_warp_q);

  // HELD TRANSFER
  // The group, its lead PC and the checks of the warp state are taken at acceptance, so they
  // must match what the resolve would form from the warp state and the transfer.
  word_t                accept_pc_q;
  logic  [         3:0] accept_barrier_q;
  word_t                lead_next;
  logic  [ THREADS-1:0] back_lanes;
  logic                 uniform;
  logic  [ THREADS-1:0] part;
  logic  [ THREADS-1:0] arrive;
  logic  [ THREADS-1:0] exit_exited;
  logic  [ THREADS-1:0] unblock;
  logic  [BARRIERS-1:0] exit_release;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      accept_pc_q      <= branch_pc_i;
      accept_barrier_q <= branch_barrier_i;
    end
  end

  always_comb begin
    lead_next = '0;
    for (int lane = THREADS - 1; lane >= 0; lane--) begin
      if (x_group_q[lane]) lead_next = x_next_q[lane];
    end
    uniform = 1'b1;
    for (int lane = 0; lane < THREADS; lane++) begin
      back_lanes[lane] = x_next_q[lane] <= accept_pc_q;
      if (x_group_q[lane] && x_next_q[lane] != lead_next) uniform = 1'b0;
    end
    part = part_q[x_warp_q][accept_barrier_q%BARRIERS];
    arrive = arrive_q[x_warp_q][accept_barrier_q%BARRIERS];
    exit_exited = exited_q[x_warp_q] | x_group_q;
    unblock = '0;
    for (int b = 0; b < BARRIERS; b++) begin
      exit_release[b] = (part_q[x_warp_q][b] & ~exit_exited & ~arrive_q[x_warp_q][b]) == '0;
      if (exit_release[b]) unblock = unblock | (arrive_q[x_warp_q][b] & cb_wait_q[x_warp_q]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid_q |-> x_onehot_q == WARPS'(1) << x_warp_q &&
      x_bar_onehot_q == BARRIERS'(1) << (accept_barrier_q % BARRIERS))
  else $error("converge: held warp or barrier decode of warp %0d is wrong", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid_q |-> x_uniform_q == uniform && x_back_q == back_lanes &&
      x_count_q == backward_q[x_warp_q])
  else $error("converge: held branch checks of warp %0d are wrong", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid_q |-> x_wait_release_q == ((part & ~exited_q[x_warp_q] & ~(arrive | x_group_q)) == '0) &&
      x_part_new_q == (part | x_group_q) && x_arrive_new_q == (arrive | x_group_q) &&
      x_cb_arrived_q == (arrive & cb_wait_q[x_warp_q]))
  else $error("converge: held barrier masks of warp %0d are wrong", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid_q |-> x_exit_exited_q == exit_exited && x_exit_release_q == exit_release &&
      x_unblock_q == unblock && x_finish_q == (exit_exited == launch_q[x_warp_q]))
  else $error("converge: held exit masks of warp %0d are wrong", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_q |-> x_group_q == group_q[x_warp_q])
  else $error("converge: held group of warp %0d differs from its group", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_q |-> x_lead_pc_q == lead_next)
  else $error("converge: held lead PC of warp %0d is not its lowest lane's", x_warp_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> running_q[hold_warp_q])
  else $error("converge: waiting transfer of warp %0d without a redirect", hold_warp_q);

  // REDIRECTS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_o |-> redirect_mask_o == group_q[redirect_warp_o] &&
      !redirect_pend_q[redirect_warp_o] && !(x_valid_q && x_warp_q == redirect_warp_o))
  else $error("converge: redirect of warp %0d does not match its group", redirect_warp_o);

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

  // PROGRESS UNDER YIELD
  // While a thread of a warp stays ready, the potential LIMIT x (yielded threads) +
  // min(count, LIMIT - 1) of the warp never falls, and every backward branch, backward jump
  // or yield of the warp raises it. It is bounded by LIMIT x THREADS, so the waiting thread is
  // selected within that many such transfers.
  logic held_limit_q;
  logic [15:0] limit_q;

  always_ff @(posedge clk_i) begin
    held_limit_q <= rst_ni;
    limit_q      <= yield_limit_i;
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_progress
    logic [31:0] limit;
    logic [31:0] phi;
    logic [31:0] phi_q;
    logic [THREADS-1:0] ready_prev_q;
    logic resolved_q;

    assign limit = (yield_limit_i == '0) ? 32'd1 : 32'(yield_limit_i);

    always_comb begin
      logic [31:0] yielded;
      yielded = '0;
      for (int unsigned lane = 0; lane < THREADS; lane++)
      yielded = yielded + 32'(yielded_q[w][lane]);
      phi = limit * yielded + ((32'(backward_q[w]) < limit - 32'd1) ? 32'(backward_q[w]) : limit - 32'd1);
    end

    always_ff @(posedge clk_i) begin
      phi_q <= phi;
      ready_prev_q <= rst_ni ? ready_q[w] : '0;
      resolved_q   <= x_effect && x_warp_q == WIDX_W'(w) && (x_kind_q == CTRL_YIELD ||
          ((x_kind_q == CTRL_BRANCH || x_kind_q == CTRL_JUMP) && x_backward));
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_limit_q && yield_limit_i == limit_q && (ready_q[w] & ready_prev_q) != '0 |->
        phi >= phi_q && (!resolved_q || phi > phi_q))
    else $error("converge: yield potential of warp %0d did not rise", w);
  end

  // SEARCH BOOKKEEPING
  // Each warp has at most one search in flight, and only while it has no group.
  for (genvar w = 0; w < WARPS; w++) begin : g_search
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (select_busy_q[w] || select_req_q[w]) |-> group_q[w] == '0 &&
        !(select_busy_q[w] && select_req_q[w]))
    else $error("converge: warp %0d searches while it has a group", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_pend_q[w] |-> group_q[w] != '0)
    else $error("converge: redirect pending for warp %0d without a group", w);

    for (genvar k = 0; k < 4; k++) begin : g_stage
      // A search started from the yielded set runs only while the ready set is empty, unless a
      // CTA barrier release has already voided it.
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stage_valid[k] && stage_warp[k] == WIDX_W'(w) |-> select_busy_q[w] &&
          (k == 0 || !stage_from_yield[k] || select_stale_q[w] || ready_q[w] == '0))
      else $error("converge: search stage %0d of warp %0d is out of step", k, w);
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_stage_pair
    for (genvar k = j + 1; k < 4; k++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(stage_valid[j] && stage_valid[k] && stage_warp[j] == stage_warp[k]))
      else $error("converge: two searches in flight for warp %0d", stage_warp[j]);
    end
  end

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
    .THREADS (THREADS),
    .WARPS   (WARPS),
    .BARRIERS(BARRIERS)
) u_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .launch_q(launch_q),
    .group_q(group_q),
    .ready_q(ready_q),
    .cb_wait_q(cb_wait_q),
    .bar_wait_q(bar_wait_q),
    .yielded_q(yielded_q),
    .exited_q(exited_q),
    .part_q(part_q),
    .arrive_q(arrive_q),
    .init_valid_i(init_valid_i),
    .init_warp_i(init_warp_i),
    .branch_valid_i(branch_valid_i),
    .branch_ready_o(branch_ready_o),
    .branch_warp_i(branch_warp_i),
    .branch_kind_i(branch_kind_i),
    .branch_pc_i(branch_pc_i),
    .branch_mask_i(branch_mask_i),
    .branch_taken_i(branch_taken_i),
    .branch_target_i(branch_target_i),
    .branch_barrier_i(branch_barrier_i),
    .redirect_valid_o(redirect_valid_o),
    .redirect_warp_o(redirect_warp_o),
    .redirect_mask_o(redirect_mask_o),
    .exit_valid_o(exit_valid_o),
    .finish_valid_o(finish_valid_o),
    .finish_warp_o(finish_warp_o),
    .bar_valid_o(bar_valid_o),
    .backward_q(backward_q),
    .redirect_pend_q(redirect_pend_q),
    .select_req_q(select_req_q),
    .select_busy_q(select_busy_q),
    .select_stale_q(select_stale_q),
    .x_valid_q(x_valid_q),
    .x_warp_q(x_warp_q),
    .x_kind_q(x_kind_q),
    .x_group_q(x_group_q),
    .x_next_q(x_next_q),
    .x_back_q(x_back_q),
    .x_lead_pc_q(x_lead_pc_q),
    .x_onehot_q(x_onehot_q),
    .x_bar_onehot_q(x_bar_onehot_q),
    .x_uniform_q(x_uniform_q),
    .x_count_q(x_count_q),
    .x_wait_release_q(x_wait_release_q),
    .x_finish_q(x_finish_q),
    .x_part_new_q(x_part_new_q),
    .x_arrive_new_q(x_arrive_new_q),
    .x_cb_arrived_q(x_cb_arrived_q),
    .x_exit_exited_q(x_exit_exited_q),
    .x_unblock_q(x_unblock_q),
    .x_exit_release_q(x_exit_release_q),
    .x_backward(x_backward),
    .x_effect(x_effect),
    .yield_limit_i(yield_limit_i),
    .stage_valid({u_select.s3_valid_q, u_select.s2_valid_q, u_select.s1_valid_q, p1_valid_q}),
    .stage_warp('{p1_warp_q, u_select.s1_warp_q, u_select.s2_warp_q, u_select.s3_warp_q}),
    .stage_from_yield({
      u_select.s3_from_yield_q, u_select.s2_from_yield_q, u_select.s1_from_yield_q, 1'b0
    })
);
