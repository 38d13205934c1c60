// Convergence unit of one partition, bound to the core's interfaces.
module sct_converge
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
          sct_warp_ctl_if.unit     warp_ctl,
          sct_branch_if.converge   branch,
          sct_redirect_if.converge redirect,
          sct_cta_if.converge      cta,
          sct_ctrl_if.unit         ctrl
);

  localparam int unsigned COUNT_W = $clog2(WARP_SIZE + 1);

  logic               init_valid;
  logic [COUNT_W-1:0] exit_count;
  logic [COUNT_W-1:0] bar_count;

  assign init_valid = warp_ctl.init_valid && 32'(part_of(warp_ctl.init_warp)) == PARTITION;

  sct_converge_core #(
      .THREADS(WARP_SIZE),
      .WARPS  (WARPS_PER_PARTITION)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_valid_i    (init_valid),
      .init_warp_i     (local_of(warp_ctl.init_warp)),
      .init_pc_i       (warp_ctl.init_pc),
      .init_mask_i     (warp_ctl.init_mask),
      .branch_valid_i  (branch.valid),
      .branch_ready_o  (branch.ready),
      .branch_warp_i   (branch.warp),
      .branch_kind_i   (branch.kind),
      .branch_pc_i     (branch.pc),
      .branch_mask_i   (branch.mask),
      .branch_taken_i  (branch.taken),
      .branch_target_i (branch.target),
      .branch_barrier_i(branch.barrier),
      .redirect_valid_o(redirect.valid),
      .redirect_warp_o (redirect.warp),
      .redirect_pc_o   (redirect.pc),
      .redirect_mask_o (redirect.mask),
      .exit_valid_o    (cta.exit_valid),
      .exit_warp_o     (cta.exit_warp),
      .exit_count_o    (exit_count),
      .finish_valid_o  (cta.finish_valid),
      .finish_warp_o   (cta.finish_warp),
      .bar_valid_o     (cta.bar_valid),
      .bar_warp_o      (cta.bar_warp),
      .bar_count_o     (bar_count),
      .bar_release_i   (cta.bar_release),
      .yield_limit_i   (ctrl.yield_limit)
  );

  assign cta.exit_count = 6'(exit_count);
  assign cta.bar_count  = 6'(bar_count);

  // Launch registers, aborts and the other control fields belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{
    warp_ctl.init_regs,
    warp_ctl.init_reg_base,
    warp_ctl.abort,
    ctrl.enable,
    ctrl.sched_mode,
    ctrl.icache_inval
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
