rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/if/sct_warp_ctl_if.sv
rtl/if/sct_issue_if.sv
rtl/if/sct_pipe_if.sv
rtl/if/sct_lsu_in_if.sv
rtl/if/sct_mma_if.sv
rtl/if/sct_wb_if.sv
rtl/if/sct_retire_if.sv
rtl/if/sct_perf_part_if.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/sct_ram_sp.sv
rtl/opc/sct_opc_pkg.sv
rtl/opc/sct_opc_arb.sv
rtl/opc/sct_opc_cu.sv
rtl/opc/sct_opc_read.sv
rtl/opc/sct_opc_stage.sv
rtl/opc/sct_opc_stage_mma.sv
rtl/opc/sct_opc.sv
rtl/common/sct_turn_chk.sv
rtl/opc/sct_opc_chk.sv
dv/unit/opc/tb_opc.sv
