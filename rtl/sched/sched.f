rtl/sched/dgn_sched_pkg.sv
rtl/sched/dgn_sched_pick.sv
rtl/sched/dgn_sched_disp.sv
rtl/sched/dgn_sched_release.sv
rtl/sched/dgn_sched_cmd.sv
rtl/sched/dgn_sched_tick.sv
rtl/sched/dgn_sched_err.sv
rtl/sched/dgn_sched_util.sv
rtl/sched/dgn_sched.sv
