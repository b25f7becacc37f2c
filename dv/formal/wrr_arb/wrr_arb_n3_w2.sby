# Proof of jice_wrr_arb with N = 3, WeightWidth = 2 (complete: abc pdr, unbounded).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT -G N=3 -G WeightWidth=2 jice_wrr_arb.sv jice_wrr_arb_fv.sv
prep -top jice_wrr_arb_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_wrr_arb.sv
jice_wrr_arb_fv.sv
