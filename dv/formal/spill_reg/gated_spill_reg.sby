# Proof of jice_spill_reg with ClockGate = 1 (one clock gate per entry, clear of the empty
# entries), T = logic [7:0] (complete: abc pdr, unbounded). The clock gates are the latch and
# AND model of jice_clk_gate, so the clock is a free input (multiclock on). test_en_i is low, clear_i free.
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_spill_reg.sv jice_spill_reg_fv.sv
prep -top jice_spill_reg_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_spill_reg.sv
jice_spill_reg_fv.sv
