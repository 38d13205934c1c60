pkg/sct_pkg.sv
pkg/sct_mem_pkg.sv
fma/sct_fp_pkg.sv
alu/sct_alu_pkg.sv
opc/sct_opc_pkg.sv
lsu/sct_lsu_pkg.sv
ecc/sct_ecc_pkg.sv
if/sct_warp_ctl_if.sv
if/sct_ctx_if.sv
if/sct_ibuf_if.sv
if/sct_redirect_if.sv
if/sct_branch_if.sv
if/sct_cta_if.sv
if/sct_issue_if.sv
if/sct_pipe_if.sv
if/sct_mma_if.sv
if/sct_lsu_in_if.sv
if/sct_wb_if.sv
if/sct_retire_if.sv
if/sct_lsu_evt_if.sv
if/sct_trap_if.sv
if/sct_refill_if.sv
if/sct_ctrl_if.sv
if/sct_status_if.sv
if/sct_perf_part_if.sv
if/sct_perf_mem_if.sv
if/sct_axi_if.sv
if/sct_atom_if.sv
if/sct_dmem_if.sv
common/sct_reset_sync.sv
common/sct_ram_sp.sv
ecc/sct_ecc_enc.sv
ecc/sct_ecc_dec.sv
dispatch/sct_dispatch_fit_sel.sv
dispatch/sct_dispatch_fit.sv
dispatch/sct_dispatch_alloc.sv
dispatch/sct_dispatch.sv
fetch/sct_fetch_decode.sv
fetch/sct_fetch_icache.sv
fetch/sct_fetch.sv
converge/sct_converge_level.sv
converge/sct_converge_select.sv
converge/sct_converge_core.sv
converge/sct_converge.sv
sched/sct_sched_age.sv
sched/sct_sched_replay.sv
sched/sct_sched.sv
opc/sct_opc_arb.sv
opc/sct_opc_cu.sv
opc/sct_opc_read.sv
opc/sct_opc_stage.sv
opc/sct_opc_stage_mma.sv
opc/sct_opc.sv
alu/sct_alu_div.sv
alu/sct_alu_warp.sv
alu/sct_alu.sv
fma/sct_fma_lane.sv
fma/sct_fma_half.sv
fma/sct_fma.sv
sfu/sct_sfu_table.sv
sfu/sct_sfu_approx.sv
sfu/sct_sfu_divsqrt.sv
sfu/sct_sfu.sv
mma/sct_mma_round.sv
mma/sct_mma_dot.sv
mma/sct_mma.sv
lsu/sct_lsu_addr.sv
lsu/sct_lsu_atom.sv
lsu/sct_lsu_load.sv
lsu/sct_lsu_retire.sv
lsu/sct_lsu_smem.sv
lsu/sct_lsu_line.sv
lsu/sct_lsu_hold.sv
lsu/sct_lsu_order.sv
lsu/sct_lsu.sv
l1d/sct_l1d_atom.sv
l1d/sct_l1d_fill.sv
l1d/sct_l1d_miss.sv
l1d/sct_l1d_write.sv
l1d/sct_l1d.sv
regs/sct_regs.sv
core/sct_core.sv
