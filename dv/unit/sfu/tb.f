rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/if/sct_pipe_if.sv
rtl/if/sct_wb_if.sv
rtl/if/sct_perf_part_if.sv
rtl/fma/sct_fp_pkg.sv
rtl/sfu/sct_sfu_table.sv
rtl/sfu/sct_sfu_approx.sv
rtl/sfu/sct_sfu_divsqrt.sv
rtl/sfu/sct_sfu.sv
rtl/common/sct_pipe_chk.sv
rtl/common/sct_fp_result_chk.sv
rtl/sfu/sct_sfu_chk.sv
dv/unit/sfu/tb_sfu.sv
