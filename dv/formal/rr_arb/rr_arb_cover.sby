# Reachability of the cover points of jice_rr_arb_fv for N = 2, 3 and Lock = 0, 1.
# Run from this directory.
[tasks]
n2_lock0
n2_lock1
n3_lock0
n3_lock1

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
n2_lock0: read_slang -DJICE_NO_ASSERT -G N=2 -G Lock=0 jice_rr_arb.sv jice_rr_arb_fv.sv
n2_lock1: read_slang -DJICE_NO_ASSERT -G N=2 -G Lock=1 jice_rr_arb.sv jice_rr_arb_fv.sv
n3_lock0: read_slang -DJICE_NO_ASSERT -G N=3 -G Lock=0 jice_rr_arb.sv jice_rr_arb_fv.sv
n3_lock1: read_slang -DJICE_NO_ASSERT -G N=3 -G Lock=1 jice_rr_arb.sv jice_rr_arb_fv.sv
prep -top jice_rr_arb_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_rr_arb.sv
jice_rr_arb_fv.sv
