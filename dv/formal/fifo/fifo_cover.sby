# Reachability of the cover points of jice_fifo_fv at Depth 1 to 4 (checks that the assumptions
# leave the proofs something to prove). Run from this directory.
[tasks]
d1
d2
d3
d4

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
d1: read_slang -DJICE_NO_ASSERT -G Depth=1 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d2: read_slang -DJICE_NO_ASSERT -G Depth=2 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d3: read_slang -DJICE_NO_ASSERT -G Depth=3 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
d4: read_slang -DJICE_NO_ASSERT -G Depth=4 jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_fifo_fv.sv
prep -top jice_fifo_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_fifo.sv
jice_fifo_fv.sv
