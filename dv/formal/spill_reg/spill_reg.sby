# Proof of jice_spill_reg with ClockGate = 0, T = logic [7:0], clear_i free (complete: abc pdr,
# unbounded).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT jice_clk_gate.sv jice_gated_reg.sv jice_spill_reg.sv jice_spill_reg_fv.sv
prep -top jice_spill_reg_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_spill_reg.sv
jice_spill_reg_fv.sv
