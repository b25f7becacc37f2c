# Proof of jice_rr_arb with N = 2, Lock = 0, T = logic [7:0] (complete: abc pdr, unbounded).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT -G N=2 -G Lock=0 jice_rr_arb.sv jice_rr_arb_fv.sv
prep -top jice_rr_arb_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_rr_arb.sv
jice_rr_arb_fv.sv
