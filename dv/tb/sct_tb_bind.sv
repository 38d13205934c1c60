// Probe bindings of the top-level testbench.
bind sct_opc sct_trace_probe #(
    .PARTITION(PARTITION)
) u_trace_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_valid  (issue.valid),
    .issue_warp   (issue.warp),
    .issue_pc     (issue.pc),
    .issue_mask   (issue.mask),
    .issue_replay (issue.replay),
    .issue_uop    (issue.uop),
    .issue_fcsr   (issue.fcsr),
    .wb_alu_fire  (wb_alu.valid & wb_alu.ready),
    .wb_alu_warp  (wb_alu.warp),
    .wb_alu_rd    (wb_alu.rd),
    .wb_alu_rd_we (wb_alu.rd_we),
    .wb_alu_mask  (wb_alu.mask),
    .wb_alu_whole (wb_alu.whole),
    .wb_alu_data  (wb_alu.data),
    .wb_alu_last  (wb_alu.last),
    .wb_alu_fflags(wb_alu.fflags),
    .wb_fma_fire  (wb_fma.valid & wb_fma.ready),
    .wb_fma_warp  (wb_fma.warp),
    .wb_fma_rd    (wb_fma.rd),
    .wb_fma_rd_we (wb_fma.rd_we),
    .wb_fma_mask  (wb_fma.mask),
    .wb_fma_whole (wb_fma.whole),
    .wb_fma_data  (wb_fma.data),
    .wb_fma_last  (wb_fma.last),
    .wb_fma_fflags(wb_fma.fflags),
    .wb_sfu_fire  (wb_sfu.valid & wb_sfu.ready),
    .wb_sfu_warp  (wb_sfu.warp),
    .wb_sfu_rd    (wb_sfu.rd),
    .wb_sfu_rd_we (wb_sfu.rd_we),
    .wb_sfu_mask  (wb_sfu.mask),
    .wb_sfu_whole (wb_sfu.whole),
    .wb_sfu_data  (wb_sfu.data),
    .wb_sfu_last  (wb_sfu.last),
    .wb_sfu_fflags(wb_sfu.fflags),
    .wb_lsu_fire  (wb_lsu.valid & wb_lsu.ready),
    .wb_lsu_warp  (wb_lsu.warp),
    .wb_lsu_rd    (wb_lsu.rd),
    .wb_lsu_rd_we (wb_lsu.rd_we),
    .wb_lsu_mask  (wb_lsu.mask),
    .wb_lsu_whole (wb_lsu.whole),
    .wb_lsu_data  (wb_lsu.data),
    .wb_lsu_last  (wb_lsu.last),
    .wb_lsu_fflags(wb_lsu.fflags)
);

bind sct_dispatch sct_ctx_probe u_ctx_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .init_valid(warp_ctl.init_valid),
    .init_warp (warp_ctl.init_warp),
    .init_pc   (warp_ctl.init_pc),
    .init_mask (warp_ctl.init_mask),
    .init_regs (warp_ctl.init_regs),
    .warp_abort(warp_ctl.abort),
    .ctx_table (ctx.ctx),
    .trap_sched(trap_sched),
    .trap_alu  (trap_alu),
    .trap_lsu  (trap_lsu)
);

bind sct_lsu_smem sct_smem_probe u_smem_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .take  (start_i & free_o),
    .inst  (inst_i),
    .lanes (lanes_i)
);
