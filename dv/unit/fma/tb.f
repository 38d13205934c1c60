rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/if/sct_pipe_if.sv
rtl/if/sct_wb_if.sv
rtl/if/sct_perf_part_if.sv
rtl/fma/sct_fp_pkg.sv
rtl/fma/sct_fma_lane.sv
rtl/fma/sct_fma_half.sv
rtl/fma/sct_fma.sv
rtl/common/sct_pipe_chk.sv
rtl/common/sct_fp_result_chk.sv
rtl/fma/sct_fma_chk.sv
dv/unit/fma/tb_fma.sv
