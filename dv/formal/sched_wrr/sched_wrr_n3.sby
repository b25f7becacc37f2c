# Proof of jice_sched_wrr with N = 3 (complete: abc pdr, unbounded; "pdr -l" toggles off the
# anytime schedule that sby selects, whose wall-clock slices make the run time follow the load:
# formal proofs document, "Method").
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr -l

[script]
read_slang -DJICE_NO_ASSERT -G N=3 jice_sched_wrr.sv jice_sched_wrr_fv.sv
prep -top jice_sched_wrr_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/sched/jice_sched_wrr.sv
jice_sched_wrr_fv.sv
