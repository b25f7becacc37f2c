+incdir+rtl/sched
rtl/sched/jice_sched_pkg.sv
rtl/sched/jice_sched_wrr.sv
rtl/sched/jice_sched_fetch.sv
rtl/sched/jice_sched_decode.sv
rtl/sched/jice_sched_list_walk.sv
rtl/sched/jice_sched_list_emit.sv
rtl/sched/jice_sched_list.sv
rtl/sched/jice_sched_issue.sv
rtl/sched/jice_sched.sv
