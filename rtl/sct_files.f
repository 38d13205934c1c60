pkg/sct_pkg.sv
if/sct_warp_ctl_if.sv
if/sct_ctx_if.sv
if/sct_ibuf_if.sv
if/sct_redirect_if.sv
if/sct_branch_if.sv
if/sct_cta_if.sv
if/sct_issue_if.sv
if/sct_pipe_if.sv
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
common/sct_reset_sync.sv
common/sct_ram_sp.sv
regs/sct_regs.sv
core/sct_core.sv
