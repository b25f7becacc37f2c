# Reachability of the cover points of jice_sched_wrr_fv with N = 3 (WaitMax_C needs the 45
# accepted grants of the bound, so the depth is 60). Run from this directory.
[options]
mode cover
depth 60

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -G N=3 jice_sched_wrr.sv jice_sched_wrr_fv.sv
prep -top jice_sched_wrr_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/sched/jice_sched_wrr.sv
jice_sched_wrr_fv.sv
