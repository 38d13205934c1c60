rtl/pkg/sct_cfg_large.sv
rtl/pkg/sct_pkg.sv
rtl/fma/sct_fp_pkg.sv
rtl/if/sct_mma_if.sv
rtl/if/sct_wb_if.sv
rtl/if/sct_trap_if.sv
rtl/if/sct_perf_part_if.sv
rtl/mma/sct_mma_round.sv
rtl/mma/sct_mma_dot.sv
rtl/mma/sct_mma.sv
rtl/mma/sct_mma_chk.sv
dv/unit/mma/tb_mma.sv
