# Proof of the fast path of jice_cmac_chain (the AES's latency fixed, so a slot whose block
# leaves the AES is picked in that cycle, from the delay line) at body-controller with Slots = 2,
# a pool of 4 blocks and an AES latency of 3 cycles (AesFixedLatency; the unrolled AES's is 56):
# the claims of the other proofs at once (AesSlot_A, AesHold_A, MacLive_A, Blocks_A), the AES
# returning every request exactly 3 cycles after it was taken, with the wrapper's lemmas (and
# the AES pipeline against the unit's delay line). Complete: k-induction (smtbmc yices, 3 solver
# steps, base case and induction step both pass), unbounded. The clock gates of the RAM rows and
# registers are the latch and AND model of jice_clk_gate, so the clock is a free input
# (multiclock on).
# Run from this directory (dv/formal/run_formal does).
[options]
mode prove
multiclock on
depth 3

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -G PoolBlocks=4 -G AesFixedLatency=3 -DJICE_FV_FIXED -DJICE_FV_LEMMAS -I. jice_cfg_pkg.sv jice_pkg.sv jice_aes_pkg.sv jice_cmac_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_ram_2p.sv jice_fifo.sv jice_ram_fifo.sv jice_cmac_chain.sv jice_cmac_chain_fv.sv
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
