rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/if/sct_warp_ctl_if.sv
rtl/if/sct_ibuf_if.sv
rtl/if/sct_issue_if.sv
rtl/if/sct_retire_if.sv
rtl/if/sct_lsu_evt_if.sv
rtl/if/sct_trap_if.sv
rtl/if/sct_ctrl_if.sv
rtl/if/sct_perf_part_if.sv
rtl/sched/sct_sched_age.sv
rtl/sched/sct_sched_replay.sv
rtl/sched/sct_sched.sv
rtl/sched/sct_sched_chk.sv
dv/unit/sched/tb_sched.sv
