# Proof of the AES request properties of jice_cmac_chain (AesSlot_A, AesHold_A) at
# body-controller with Slots = 2 and a pool of 4 blocks (PoolBlocks, the smallest the unit
# allows), with the inductive lemmas of the wrapper (a ghost record per pool entry: lists, free
# entries, jobs, blocks in flight, stage R) asserted and proved with them. Complete: k-induction
# (smtbmc yices, 3 solver steps, base case and induction step both pass), unbounded. The clock
# gates of the RAM rows and registers are the latch and AND model of jice_clk_gate, so the clock
# is a free input (multiclock on).
# Run from this directory (dv/formal/run_formal does).
[options]
mode prove
multiclock on
depth 3

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -G PoolBlocks=4 -DJICE_FV_LEMMAS -I. jice_cfg_pkg.sv jice_pkg.sv jice_aes_pkg.sv jice_cmac_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_ram_2p.sv jice_fifo.sv jice_ram_fifo.sv jice_cmac_chain.sv jice_cmac_chain_fv.sv
prep -top jice_cmac_chain_fv
memory_map

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/aes/jice_aes_pkg.sv
../../../rtl/cmac/jice_cmac_pkg.sv
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_ram_2p.sv
../../../rtl/common/jice_fifo.sv
../../../rtl/common/jice_ram_fifo.sv
../../../rtl/cmac/jice_cmac_chain.sv
jice_cmac_chain_fv.sv
