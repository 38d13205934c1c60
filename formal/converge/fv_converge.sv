// Formal harness of the convergence core at four threads and two warps.
module fv_converge
  import sct_pkg::*;
#(
    parameter int unsigned THREADS = 4,
    parameter int unsigned WARPS = 2,
    parameter int unsigned BARRIERS = 16,
    parameter int unsigned LIMIT = 2,  // yield limit of the progress task
    localparam int unsigned WIDX_W = (WARPS > 1) ? $clog2(WARPS) : 1,
    localparam int unsigned COUNT_W = $clog2(THREADS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                init_valid_i,
    input logic  [ WIDX_W-1:0] init_warp_i,
    input word_t               init_pc_i,
    input logic  [THREADS-1:0] init_mask_i,

    input logic                           branch_valid_i,
    input logic       [ WIDX_W-1:0]       branch_warp_i,
    input ctrl_kind_e                     branch_kind_i,
    input word_t                          branch_pc_i,
    input logic       [THREADS-1:0]       branch_mask_i,
    input logic       [THREADS-1:0]       branch_taken_i,
    input logic       [THREADS-1:0][31:0] branch_target_i,
    input logic       [        3:0]       branch_barrier_i,

    input logic [WARPS-1:0] bar_release_i,
    input logic [     15:0] yield_limit_i
);

  logic                branch_ready;
  logic                redirect_valid;
  logic  [ WIDX_W-1:0] redirect_warp;
  word_t               redirect_pc;
  logic  [THREADS-1:0] redirect_mask;
  logic                exit_valid;
  logic  [ WIDX_W-1:0] exit_warp;
  logic  [COUNT_W-1:0] exit_count;
  logic                finish_valid;
  logic  [ WIDX_W-1:0] finish_warp;
  logic                bar_valid;
  logic  [ WIDX_W-1:0] bar_warp;
  logic  [COUNT_W-1:0] bar_count;

  sct_converge_core #(
      .THREADS (THREADS),
      .WARPS   (WARPS),
      .BARRIERS(BARRIERS)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_valid_i    (init_valid_i),
      .init_warp_i     (init_warp_i),
      .init_pc_i       (init_pc_i),
      .init_mask_i     (init_mask_i),
      .branch_valid_i  (branch_valid_i),
      .branch_ready_o  (branch_ready),
      .branch_warp_i   (branch_warp_i),
      .branch_kind_i   (branch_kind_i),
      .branch_pc_i     (branch_pc_i),
      .branch_mask_i   (branch_mask_i),
      .branch_taken_i  (branch_taken_i),
      .branch_target_i (branch_target_i),
      .branch_barrier_i(branch_barrier_i),
      .redirect_valid_o(redirect_valid),
      .redirect_warp_o (redirect_warp),
      .redirect_pc_o   (redirect_pc),
      .redirect_mask_o (redirect_mask),
      .exit_valid_o    (exit_valid),
      .exit_warp_o     (exit_warp),
      .exit_count_o    (exit_count),
      .finish_valid_o  (finish_valid),
      .finish_warp_o   (finish_warp),
      .bar_valid_o     (bar_valid),
      .bar_warp_o      (bar_warp),
      .bar_count_o     (bar_count),
      .bar_release_i   (bar_release_i),
      .yield_limit_i   (yield_limit_i)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

`ifdef ENV
  always_comb assume (rst_ni == started_q);
`else
  always_comb if (!started_q) assume (!rst_ni);
`endif

`ifdef ENV
  // FETCH AND ALU
  // A warp sends one transfer per redirect, under the redirect's mask, and holds it until taken.
  logic [WARPS-1:0] running_q;
  logic [WARPS-1:0] launched_q;
  logic [THREADS-1:0] run_mask_q[WARPS];
  logic hold_q;
  logic [WIDX_W-1:0] hold_warp_q;
  ctrl_kind_e hold_kind_q;
  word_t hold_pc_q;
  logic [THREADS-1:0] hold_mask_q;
  logic [THREADS-1:0] hold_taken_q;
  logic [THREADS-1:0][31:0] hold_target_q;
  logic accept;
  logic backward;

  assign accept = branch_valid_i && branch_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= '0;
      launched_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      if (redirect_valid) begin
        running_q[redirect_warp]  <= 1'b1;
        run_mask_q[redirect_warp] <= redirect_mask;
      end
      if (accept) running_q[branch_warp_i] <= 1'b0;
      if (init_valid_i) launched_q[init_warp_i] <= 1'b1;
      hold_q <= branch_valid_i && !branch_ready;
    end
    hold_warp_q   <= branch_warp_i;
    hold_kind_q   <= branch_kind_i;
    hold_pc_q     <= branch_pc_i;
    hold_mask_q   <= branch_mask_i;
    hold_taken_q  <= branch_taken_i;
    hold_target_q <= branch_target_i;
  end

  always_comb begin
    backward = 1'b0;
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      if (branch_mask_i[lane]) begin
        if (branch_taken_i[lane] ? branch_target_i[lane] <= branch_pc_i : branch_pc_i + 32'd4 <= branch_pc_i) begin
          backward = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (branch_valid_i) begin
      assume (running_q[branch_warp_i]);
      assume (branch_mask_i == run_mask_q[branch_warp_i]);
`ifdef PROGRESS
      // A spinning warp: every transfer is a backward branch or jump, or a yield.
      assume (branch_kind_i == CTRL_YIELD ||
              ((branch_kind_i == CTRL_BRANCH || branch_kind_i == CTRL_JUMP) && backward));
`else
      assume (branch_kind_i inside {CTRL_BRANCH, CTRL_JUMP, CTRL_YIELD, CTRL_BAR_SYNC});
`endif
    end
    if (hold_q) begin
      assume (branch_valid_i);
      assume (branch_warp_i == hold_warp_q && branch_kind_i == hold_kind_q);
      assume (branch_pc_i == hold_pc_q && branch_mask_i == hold_mask_q);
      assume (branch_taken_i == hold_taken_q && branch_target_i == hold_target_q);
    end
    if (init_valid_i) begin
      assume (!launched_q[init_warp_i]);
      assume (init_mask_i != '0);
    end
`ifdef PROGRESS
    assume (bar_release_i == '0);
`endif
`ifdef LATENCY
    // Latency does not depend on PC values, so programs of 64 instructions keep the solver fast.
    assume (init_pc_i[31:8] == '0 && init_pc_i[1:0] == '0);
    assume (branch_pc_i[31:8] == '0 && branch_pc_i[1:0] == '0);
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      assume (branch_target_i[lane][31:8] == '0 && branch_target_i[lane][1:0] == '0);
    end
`endif
    assume (yield_limit_i == 16'(LIMIT));
  end

  // The harness view agrees with the core: a running warp's mask is its group, a redirect
  // carries the group, and a taken transfer has left the running set.
  for (genvar w = 0; w < WARPS; w++) begin : g_view
    always_comb begin
      if (rst_ni && started_q) begin
        assert (!running_q[w] || run_mask_q[w] == u_core.group_q[w]);
        assert (!running_q[w] || u_core.group_q[w] != '0);
        assert (!running_q[w] || !u_core.redirect_pend_q[w]);
        assert (!(u_core.x_valid_q && u_core.x_warp_q == WIDX_W'(w)) || !running_q[w]);
        assert (!(hold_q && hold_warp_q == WIDX_W'(w)) || running_q[w]);
        assert (!running_q[w] || !u_core.select_busy_q[w]);
        assert (u_core.launch_q[w] == '0 || launched_q[w]);
        assert (!(u_core.x_valid_q && u_core.x_warp_q == WIDX_W'(w)) || !u_core.redirect_pend_q[w]);
        assert (!(redirect_valid && redirect_warp == WIDX_W'(w)) || !u_core.redirect_pend_q[w]);
      end
    end
  end

  always_comb begin
    if (rst_ni && started_q && redirect_valid) begin
      assert (redirect_mask == u_core.group_q[redirect_warp]);
      assert (!running_q[redirect_warp]);
      assert (!(u_core.x_valid_q && u_core.x_warp_q == redirect_warp));
    end
  end

  // The held copy of the transfer's group tracks the group it was read from, and the held lead
  // PC is the next PC of its lowest lane.
  word_t lead_next;

  always_comb begin
    lead_next = '0;
    for (int lane = THREADS - 1; lane >= 0; lane--) begin
      if (u_core.x_group_q[lane]) lead_next = u_core.x_next_q[lane];
    end
    if (rst_ni && started_q && u_core.x_valid_q) begin
      assert (u_core.x_group_q == u_core.group_q[u_core.x_warp_q]);
      assert (u_core.x_lead_pc_q == lead_next);
    end
  end
`endif

endmodule
