# Proof of the block-count property of jice_cmac_chain (Blocks_A) at
# body-controller with Slots = 2 and a pool of 8 blocks, with its inductive form as lemmas
# (BlocksPending_A, PoolEntries_A: complete, abc pdr, unbounded; "pdr -l" toggles off the
# anytime schedule that sby selects, whose wall-clock slices make the run time follow the load:
# formal proofs document, "Method"). The clock gates of the RAM rows and registers are the latch
# and AND model of jice_clk_gate, so the clock is a free input (multiclock on).
# Run from this directory (dv/formal/run_formal does).
[options]
mode prove
multiclock on

[engines]
abc pdr -l

[script]
read_slang -DJICE_NO_ASSERT -DJICE_FV_COUNT -I. jice_cfg_pkg.sv jice_pkg.sv jice_cmac_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_ram_2p.sv jice_fifo.sv jice_ram_fifo.sv jice_cmac_chain.sv jice_cmac_chain_fv.sv
prep -top jice_cmac_chain_fv
memory_map

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/cmac/jice_cmac_pkg.sv
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_ram_2p.sv
../../../rtl/common/jice_fifo.sv
../../../rtl/common/jice_ram_fifo.sv
../../../rtl/cmac/jice_cmac_chain.sv
jice_cmac_chain_fv.sv
