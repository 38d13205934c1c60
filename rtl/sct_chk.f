alu/sct_alu_chk.sv
common/sct_fp_result_chk.sv
common/sct_pipe_chk.sv
common/sct_turn_chk.sv
converge/sct_converge_chk.sv
dispatch/sct_dispatch_chk.sv
fetch/sct_fetch_chk.sv
fma/sct_fma_chk.sv
l1d/sct_l1d_chk.sv
l1d/sct_l1d_order_chk.sv
lsu/sct_lsu_chk.sv
mma/sct_mma_chk.sv
opc/sct_opc_chk.sv
sched/sct_sched_chk.sv
sfu/sct_sfu_chk.sv
