# The SFU against a copy with one mutated line. The unchanged recurrence and approximation
# units are black boxes in both, so their inputs are compared and their outputs matched.

[gold]
read_slang --best-effort-hierarchy --top fv_sfu rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_pipe_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/sfu/sct_sfu_table.sv rtl/sfu/sct_sfu_approx.sv rtl/sfu/sct_sfu_divsqrt.sv rtl/sfu/sct_sfu.sv formal/equiv/fv_sfu.sv
blackbox sct_sfu_approx$* sct_sfu_divsqrt$*
prep -top fv_sfu
memory
flatten

[gate]
read_slang --best-effort-hierarchy --top fv_sfu rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_pipe_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/sfu/sct_sfu_table.sv rtl/sfu/sct_sfu_approx.sv rtl/sfu/sct_sfu_divsqrt.sv @GATE@ formal/equiv/fv_sfu.sv
blackbox sct_sfu_approx$* sct_sfu_divsqrt$*
prep -top fv_sfu
memory
flatten

[strategy sat]
use sat
depth 5
