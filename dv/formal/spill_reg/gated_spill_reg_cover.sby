# Reachability of the cover points of jice_spill_reg_fv with ClockGate = 1, the clock free
# (multiclock on: a clock cycle takes two solver steps, hence the depth). Run from this directory.
[options]
mode cover
multiclock on
depth 32

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_spill_reg.sv jice_spill_reg_fv.sv
prep -top jice_spill_reg_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_spill_reg.sv
jice_spill_reg_fv.sv
