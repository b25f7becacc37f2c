# Reachability of the cover points of jice_wrr_arb_fv with N = 3, WeightWidth = 2.
# Run from this directory.
[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -G N=3 -G WeightWidth=2 jice_wrr_arb.sv jice_wrr_arb_fv.sv
prep -top jice_wrr_arb_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_wrr_arb.sv
jice_wrr_arb_fv.sv
