# Check of the header claim of jice_wrr_arb (CheckStable = 1): a grant that is not accepted stays
# while its requester keeps requesting, whatever the other requests and the weights do. N = 3 and
# WeightWidth = 2, the wrapper's defaults (complete: abc pdr, unbounded).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT -G CheckStable=1 jice_wrr_arb.sv jice_wrr_arb_fv.sv
prep -top jice_wrr_arb_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_wrr_arb.sv
jice_wrr_arb_fv.sv
