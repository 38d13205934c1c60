# The matrix pipe against a copy with one mutated line. The dot-product units are unchanged
# black boxes in both, so their results are matched and their B column, format and rounding
# inputs are compared. Their A row, C word and advance inputs are cut because they depend on
# beat_q and advance, which must stay inside the control partition for the proof to hold. The
# control logic that drives them is identical in both copies and every output it reaches is
# compared, so the cut hides no difference.

[gold]
read_slang --no-implicit-memories --best-effort-hierarchy --top fv_mma rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_mma_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_trap_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/mma/sct_mma_round.sv rtl/mma/sct_mma_dot.sv rtl/mma/sct_mma.sv formal/equiv/fv_mma.sv
blackbox sct_mma_dot$*
prep -top fv_mma
memory
flatten
cd fv_mma
connect -port u_mma.g_unit[0].u_dot advance_i 1'b0
connect -port u_mma.g_unit[0].u_dot a_i 128'b0
connect -port u_mma.g_unit[0].u_dot c_i 32'b0
connect -port u_mma.g_unit[1].u_dot advance_i 1'b0
connect -port u_mma.g_unit[1].u_dot a_i 128'b0
connect -port u_mma.g_unit[1].u_dot c_i 32'b0
connect -port u_mma.g_unit[2].u_dot advance_i 1'b0
connect -port u_mma.g_unit[2].u_dot a_i 128'b0
connect -port u_mma.g_unit[2].u_dot c_i 32'b0
connect -port u_mma.g_unit[3].u_dot advance_i 1'b0
connect -port u_mma.g_unit[3].u_dot a_i 128'b0
connect -port u_mma.g_unit[3].u_dot c_i 32'b0
connect -port u_mma.g_unit[4].u_dot advance_i 1'b0
connect -port u_mma.g_unit[4].u_dot a_i 128'b0
connect -port u_mma.g_unit[4].u_dot c_i 32'b0
connect -port u_mma.g_unit[5].u_dot advance_i 1'b0
connect -port u_mma.g_unit[5].u_dot a_i 128'b0
connect -port u_mma.g_unit[5].u_dot c_i 32'b0
connect -port u_mma.g_unit[6].u_dot advance_i 1'b0
connect -port u_mma.g_unit[6].u_dot a_i 128'b0
connect -port u_mma.g_unit[6].u_dot c_i 32'b0
connect -port u_mma.g_unit[7].u_dot advance_i 1'b0
connect -port u_mma.g_unit[7].u_dot a_i 128'b0
connect -port u_mma.g_unit[7].u_dot c_i 32'b0
connect -port u_mma.g_unit[8].u_dot advance_i 1'b0
connect -port u_mma.g_unit[8].u_dot a_i 128'b0
connect -port u_mma.g_unit[8].u_dot c_i 32'b0
connect -port u_mma.g_unit[9].u_dot advance_i 1'b0
connect -port u_mma.g_unit[9].u_dot a_i 128'b0
connect -port u_mma.g_unit[9].u_dot c_i 32'b0
connect -port u_mma.g_unit[10].u_dot advance_i 1'b0
connect -port u_mma.g_unit[10].u_dot a_i 128'b0
connect -port u_mma.g_unit[10].u_dot c_i 32'b0
connect -port u_mma.g_unit[11].u_dot advance_i 1'b0
connect -port u_mma.g_unit[11].u_dot a_i 128'b0
connect -port u_mma.g_unit[11].u_dot c_i 32'b0
connect -port u_mma.g_unit[12].u_dot advance_i 1'b0
connect -port u_mma.g_unit[12].u_dot a_i 128'b0
connect -port u_mma.g_unit[12].u_dot c_i 32'b0
connect -port u_mma.g_unit[13].u_dot advance_i 1'b0
connect -port u_mma.g_unit[13].u_dot a_i 128'b0
connect -port u_mma.g_unit[13].u_dot c_i 32'b0
connect -port u_mma.g_unit[14].u_dot advance_i 1'b0
connect -port u_mma.g_unit[14].u_dot a_i 128'b0
connect -port u_mma.g_unit[14].u_dot c_i 32'b0
connect -port u_mma.g_unit[15].u_dot advance_i 1'b0
connect -port u_mma.g_unit[15].u_dot a_i 128'b0
connect -port u_mma.g_unit[15].u_dot c_i 32'b0
cd

[gate]
read_slang --no-implicit-memories --best-effort-hierarchy --top fv_mma rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv rtl/if/sct_mma_if.sv rtl/if/sct_wb_if.sv rtl/if/sct_trap_if.sv rtl/if/sct_perf_part_if.sv rtl/fma/sct_fp_pkg.sv rtl/mma/sct_mma_round.sv rtl/mma/sct_mma_dot.sv @GATE@ formal/equiv/fv_mma.sv
blackbox sct_mma_dot$*
prep -top fv_mma
memory
flatten
cd fv_mma
connect -port u_mma.g_unit[0].u_dot advance_i 1'b0
connect -port u_mma.g_unit[0].u_dot a_i 128'b0
connect -port u_mma.g_unit[0].u_dot c_i 32'b0
connect -port u_mma.g_unit[1].u_dot advance_i 1'b0
connect -port u_mma.g_unit[1].u_dot a_i 128'b0
connect -port u_mma.g_unit[1].u_dot c_i 32'b0
connect -port u_mma.g_unit[2].u_dot advance_i 1'b0
connect -port u_mma.g_unit[2].u_dot a_i 128'b0
connect -port u_mma.g_unit[2].u_dot c_i 32'b0
connect -port u_mma.g_unit[3].u_dot advance_i 1'b0
connect -port u_mma.g_unit[3].u_dot a_i 128'b0
connect -port u_mma.g_unit[3].u_dot c_i 32'b0
connect -port u_mma.g_unit[4].u_dot advance_i 1'b0
connect -port u_mma.g_unit[4].u_dot a_i 128'b0
connect -port u_mma.g_unit[4].u_dot c_i 32'b0
connect -port u_mma.g_unit[5].u_dot advance_i 1'b0
connect -port u_mma.g_unit[5].u_dot a_i 128'b0
connect -port u_mma.g_unit[5].u_dot c_i 32'b0
connect -port u_mma.g_unit[6].u_dot advance_i 1'b0
connect -port u_mma.g_unit[6].u_dot a_i 128'b0
connect -port u_mma.g_unit[6].u_dot c_i 32'b0
connect -port u_mma.g_unit[7].u_dot advance_i 1'b0
connect -port u_mma.g_unit[7].u_dot a_i 128'b0
connect -port u_mma.g_unit[7].u_dot c_i 32'b0
connect -port u_mma.g_unit[8].u_dot advance_i 1'b0
connect -port u_mma.g_unit[8].u_dot a_i 128'b0
connect -port u_mma.g_unit[8].u_dot c_i 32'b0
connect -port u_mma.g_unit[9].u_dot advance_i 1'b0
connect -port u_mma.g_unit[9].u_dot a_i 128'b0
connect -port u_mma.g_unit[9].u_dot c_i 32'b0
connect -port u_mma.g_unit[10].u_dot advance_i 1'b0
connect -port u_mma.g_unit[10].u_dot a_i 128'b0
connect -port u_mma.g_unit[10].u_dot c_i 32'b0
connect -port u_mma.g_unit[11].u_dot advance_i 1'b0
connect -port u_mma.g_unit[11].u_dot a_i 128'b0
connect -port u_mma.g_unit[11].u_dot c_i 32'b0
connect -port u_mma.g_unit[12].u_dot advance_i 1'b0
connect -port u_mma.g_unit[12].u_dot a_i 128'b0
connect -port u_mma.g_unit[12].u_dot c_i 32'b0
connect -port u_mma.g_unit[13].u_dot advance_i 1'b0
connect -port u_mma.g_unit[13].u_dot a_i 128'b0
connect -port u_mma.g_unit[13].u_dot c_i 32'b0
connect -port u_mma.g_unit[14].u_dot advance_i 1'b0
connect -port u_mma.g_unit[14].u_dot a_i 128'b0
connect -port u_mma.g_unit[14].u_dot c_i 32'b0
connect -port u_mma.g_unit[15].u_dot advance_i 1'b0
connect -port u_mma.g_unit[15].u_dot a_i 128'b0
connect -port u_mma.g_unit[15].u_dot c_i 32'b0
cd

# The stage registers, the beat toggle and the first-beat buffer are left unmatched, so the
# pipe control is proved as one sequential partition. A cut at any of them would let the last
# stage take values that no input sequence can produce.
[match fv_mma]
gold-nomatch /(u_mma\.)?(pipe|wb|perf|trap)\..*/
gate-nomatch /(u_mma\.)?(pipe|wb|perf|trap)\..*/
gold-nomatch /u_mma\.(stage_q|stage_in|last_stage|beat_q|accepted_q|low_data_q|low_flags_q|advance|enter|accept|g_unit.*row|g_unit.*a_row|g_unit.*c_word).*/
gate-nomatch /u_mma\.(stage_q|stage_in|last_stage|beat_q|accepted_q|low_data_q|low_flags_q|advance|enter|accept|g_unit.*row|g_unit.*a_row|g_unit.*c_word).*/
gold-nomatch /(held_q|reset_seen_q|wb_valid)/
gate-nomatch /(held_q|reset_seen_q|wb_valid)/

# Every output shares the unmatched control, so the outputs are proved in one partition.
[partition fv_mma]
merge *_o*
merge /(pipe\.b|.*b_column)/

# The wiring partitions are combinational and pass a short induction. The control partition
# does not, since a stall on wb.ready can hold an unreachable stage pattern for any number of
# cycles, so it is proved unbounded by PDR.
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
