# The SFU against a copy with one mutated line. The unchanged recurrence and approximation
# units are black boxes in both, so their inputs are compared and their outputs matched.
# Arrays are read as flops, not memories, so the tag pipeline and the instruction queue keep
# their names and are matched entry by entry instead of starting as unnamed, unequal state.

[gold]
read_slang --no-implicit-memories --best-effort-hierarchy --top fv_sfu rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_pipe_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/sfu/sct_sfu_table.sv rtl/sfu/sct_sfu_approx.sv rtl/sfu/sct_sfu_divsqrt.sv rtl/sfu/sct_sfu.sv formal/equiv/fv_sfu.sv
blackbox sct_sfu_approx$* sct_sfu_divsqrt$*
prep -top fv_sfu
memory
flatten

[gate]
read_slang --no-implicit-memories --best-effort-hierarchy --top fv_sfu rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_pipe_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/sfu/sct_sfu_table.sv rtl/sfu/sct_sfu_approx.sv rtl/sfu/sct_sfu_divsqrt.sv @GATE@ formal/equiv/fv_sfu.sv
blackbox sct_sfu_approx$* sct_sfu_divsqrt$*
prep -top fv_sfu
memory
flatten

# The constrained lane mask must not become a cut point, or the partitions behind it would
# see every mask again. The first group is only read when beat 0 is accepted, so it is compared
# through the group register rather than on its own, and the accept strobe stays tied to the
# valid and beat inputs that the constraint looks at.
[match fv_sfu]
gold-nomatch u_sfu.first_group
gate-nomatch u_sfu.first_group
gold-nomatch u_sfu.accept
gate-nomatch u_sfu.accept
gold-nomatch empty_mask
gate-nomatch empty_mask
gold-nomatch pipe_mask
gate-nomatch pipe_mask
gold-nomatch pipe.head
gate-nomatch pipe.head
gold-nomatch u_sfu.pipe.head
gate-nomatch u_sfu.pipe.head

# Interface nets are aliases of the flat ports, so they are left to the ports' partitions.
gold-nomatch /(u_sfu\.)?(pipe|wb|perf)\..*/
gate-nomatch /(u_sfu\.)?(pipe|wb|perf)\..*/

# Every bit of a buffer written at a computed index depends on the whole write logic, so each
# buffer is proved in one partition rather than once a word. A merge needs two nets, so each
# buffer takes a small register of the input stage along.
[partition fv_sfu]
merge u_sfu.in_a_q u_sfu.in_func_q
merge u_sfu.in_b_q u_sfu.in_rm_q
merge u_sfu.result_q wb_data_o

[strategy sat]
use sat
depth 5
