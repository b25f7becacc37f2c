# Proof of jice_fifo with ClockGate = 0, T = logic [7:0] and Depth 4 (complete: abc pdr, unbounded).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT -G Depth=4 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
prep -top jice_fifo_fv
memory_map

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_fifo.sv
jice_fifo_fv.sv
