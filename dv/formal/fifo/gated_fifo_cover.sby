# Reachability of the cover points of jice_fifo_fv with ClockGate = 1 at Depth 1 to 4, the
# clock free (multiclock on: a clock cycle takes two solver steps, hence the depth).
# Run from this directory.
[tasks]
d1
d2
d3
d4

[options]
mode cover
multiclock on
depth 32

[engines]
smtbmc yices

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
