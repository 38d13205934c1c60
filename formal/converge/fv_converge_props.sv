// Proof obligations bound into the convergence core for the formal harness.
module fv_converge_props
  import sct_pkg::*;
#(
    parameter  int unsigned THREADS = 4,
    parameter  int unsigned WARPS   = 2,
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

    input logic       [      15:0] backward_q     [WARPS],
    input logic       [ WARPS-1:0] select_busy_q,
    input logic       [ WARPS-1:0] select_req_q,
    input logic       [ WARPS-1:0] select_stale_q,
    input logic                    x_valid_q,
    input ctrl_kind_e              x_kind_q,
    input logic                    x_backward,
    input logic       [ WARPS-1:0] redirect_pend_q,
    input logic                    x_effect,
    input logic       [WIDX_W-1:0] x_warp_q,
    input logic       [      15:0] yield_limit_i,

    // Search stages, oldest last
    input logic [       3:0] stage_valid,
    input logic [WIDX_W-1:0] stage_warp      [4],
    input logic [       3:0] stage_from_yield
);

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

    always_comb begin
      if (rst_ni) begin
        assert (overlap == '0);
        assert (covered == launch_q[w]);
      end
    end
  end

`ifdef PROGRESS
  // PROGRESS UNDER YIELD
  // While thread 0 of warp 0 stays ready, every transfer of warp 0 raises the potential
  // LIMIT x (yielded threads) + min(count, LIMIT - 1), which cannot exceed LIMIT x THREADS - 1,
  // so at most that many transfers of the warp run ahead of the waiting thread.
  logic [15:0] limit;
  logic [15:0] phi;
  logic [15:0] phi_q;
  logic        live_q;
  logic        waiting_q;
  logic        resolved_q;

  assign limit = (yield_limit_i == '0) ? 16'd1 : yield_limit_i;

  always_comb begin
    logic [15:0] yielded;
    yielded = '0;
    for (int unsigned lane = 0; lane < THREADS; lane++) yielded = yielded + 16'(yielded_q[0][lane]);
    phi = limit * yielded + ((backward_q[0] < limit - 16'd1) ? backward_q[0] : limit - 16'd1);
  end

  always_ff @(posedge clk_i) begin
    live_q     <= rst_ni;
    waiting_q  <= ready_q[0][0];
    resolved_q <= x_effect && x_warp_q == '0 && ready_q[0][0];
    phi_q      <= phi;
  end

  always_comb begin
    if (rst_ni && live_q && waiting_q && ready_q[0][0]) begin
      assert (phi >= phi_q);
      assert (!resolved_q || phi > phi_q);
    end
  end

  // A held transfer came from the running group, so it is backward or a yield.
  always_comb begin
    if (rst_ni && x_valid_q) begin
      assert (group_q[x_warp_q] != '0);
      assert (x_kind_q == CTRL_YIELD || ((x_kind_q == CTRL_BRANCH || x_kind_q == CTRL_JUMP) && x_backward));
    end
  end

  // SEARCH BOOKKEEPING
  // Each warp has at most one search in flight, and only while it has no group.
  for (genvar w = 0; w < WARPS; w++) begin : g_search
    always_comb begin
      if (rst_ni) begin
        assert (!select_busy_q[w] || group_q[w] == '0);
        assert (!select_req_q[w] || group_q[w] == '0);
        assert (!(select_busy_q[w] && select_req_q[w]));
        assert (!redirect_pend_q[w] || group_q[w] != '0);
        for (int unsigned k = 0; k < 4; k++) begin
          if (stage_valid[k] && stage_warp[k] == WIDX_W'(w)) begin
            assert (select_busy_q[w]);
            assert (k == 0 || !stage_from_yield[k] || select_stale_q[w] || ready_q[w] == '0);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned j = 0; j < 4; j++) begin
        for (int unsigned k = j + 1; k < 4; k++) begin
          assert (!(stage_valid[j] && stage_valid[k] && stage_warp[j] == stage_warp[k]));
        end
      end
    end
  end
`endif

`ifdef LATENCY
  // SELECTION LATENCY
  // Cycles each warp spends with a thread to run but no group.
  localparam int unsigned SELECT_BOUND = 16;

  logic [7:0] idle_q[WARPS];

  for (genvar w = 0; w < WARPS; w++) begin : g_idle
    always_ff @(posedge clk_i) begin
      if (!rst_ni || group_q[w] != '0 || (ready_q[w] | yielded_q[w]) == '0) idle_q[w] <= '0;
      else idle_q[w] <= idle_q[w] + 8'd1;
    end

    always_comb if (rst_ni) assert (idle_q[w] <= 8'(SELECT_BOUND));
  end
`endif

endmodule

bind sct_converge_core fv_converge_props #(
    .THREADS(THREADS),
    .WARPS  (WARPS)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .launch_q(launch_q),
    .group_q(group_q),
    .ready_q(ready_q),
    .cb_wait_q(cb_wait_q),
    .bar_wait_q(bar_wait_q),
    .yielded_q(yielded_q),
    .exited_q(exited_q),
    .backward_q(backward_q),
    .select_busy_q(select_busy_q),
    .select_req_q(select_req_q),
    .select_stale_q(select_stale_q),
    .x_valid_q(x_valid_q),
    .x_kind_q(x_kind_q),
    .x_backward(x_backward),
    .redirect_pend_q(redirect_pend_q),
    .x_effect(x_effect),
    .x_warp_q(x_warp_q),
    .yield_limit_i(yield_limit_i),
    .stage_valid({u_select.s3_valid_q, u_select.s2_valid_q, u_select.s1_valid_q, p1_valid_q}),
    .stage_warp('{p1_warp_q, u_select.s1_warp_q, u_select.s2_warp_q, u_select.s3_warp_q}),
    .stage_from_yield({
      u_select.s3_from_yield_q, u_select.s2_from_yield_q, u_select.s1_from_yield_q, 1'b0
    })
);
