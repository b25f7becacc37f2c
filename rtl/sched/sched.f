rtl/sched/jice_sched_pkg.sv
rtl/sched/jice_sched_fetch.sv
rtl/sched/jice_sched_decode.sv
rtl/sched/jice_sched_list.sv
rtl/sched/jice_sched_issue.sv
rtl/sched/jice_sched.sv
