# Proof of jice_fifo with ClockGate = 1 (one clock gate per entry), T = logic [7:0] and Depth 1
# to 4 (complete: abc pdr, unbounded). The clock gates are the latch and AND model of
# jice_clk_gate, so the clock is a free input (multiclock on) and the entries are clocked by
# their gated clocks. test_en_i is low.
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
d1
d2
d3
d4

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
d1: read_slang -DJICE_NO_ASSERT -G Depth=1 -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d2: read_slang -DJICE_NO_ASSERT -G Depth=2 -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d3: read_slang -DJICE_NO_ASSERT -G Depth=3 -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d4: read_slang -DJICE_NO_ASSERT -G Depth=4 -G ClockGate=1 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
prep -top jice_fifo_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_fifo.sv
jice_fifo_fv.sv
