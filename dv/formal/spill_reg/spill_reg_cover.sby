# Reachability of the cover points of jice_spill_reg_fv. Run from this directory.
[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT jice_clk_gate.sv jice_gated_reg.sv jice_spill_reg.sv jice_spill_reg_fv.sv
prep -top jice_spill_reg_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_spill_reg.sv
jice_spill_reg_fv.sv
