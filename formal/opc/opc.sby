[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_opc fv_opc_cfg.sv sct_pkg.sv sct_warp_ctl_if.sv sct_issue_if.sv sct_pipe_if.sv sct_lsu_in_if.sv sct_mma_if.sv sct_wb_if.sv sct_retire_if.sv sct_perf_part_if.sv sct_ram_sp.sv sct_opc_pkg.sv sct_opc_arb.sv sct_opc_cu.sv sct_opc_read.sv sct_opc_stage.sv sct_opc_stage_mma.sv sct_opc.sv fv_opc_props.sv fv_opc.sv
prep -top fv_opc

[files]
fv_opc_cfg.sv
../../rtl/pkg/sct_pkg.sv
../../rtl/if/sct_warp_ctl_if.sv
../../rtl/if/sct_issue_if.sv
../../rtl/if/sct_pipe_if.sv
../../rtl/if/sct_lsu_in_if.sv
../../rtl/if/sct_mma_if.sv
../../rtl/if/sct_wb_if.sv
../../rtl/if/sct_retire_if.sv
../../rtl/if/sct_perf_part_if.sv
../../rtl/common/sct_ram_sp.sv
../../rtl/opc/sct_opc_pkg.sv
../../rtl/opc/sct_opc_arb.sv
../../rtl/opc/sct_opc_cu.sv
../../rtl/opc/sct_opc_read.sv
../../rtl/opc/sct_opc_stage.sv
../../rtl/opc/sct_opc_stage_mma.sv
../../rtl/opc/sct_opc.sv
fv_opc_props.sv
fv_opc.sv
