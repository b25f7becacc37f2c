# Cover run of the jice_cmac_chain proofs (the wrapper's JICE_FV_COVER points) at
# body-controller with Slots = 2 and a pool of 8 blocks, under the proofs' assumptions: a MAC,
# both slots with pending blocks, a pick of the slot whose block left the AES, the pool full
# with a block refused, an entry reused, a link read as it is written, a returned entry handed
# out past the empty free FIFO (bounded: smtbmc yices, 40 solver steps).
# Run from this directory (dv/formal/run_formal does).
[options]
mode cover
depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -DJICE_FV_COVER -I. jice_cfg_pkg.sv jice_pkg.sv jice_aes_pkg.sv jice_cmac_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_ram_2p.sv jice_fifo.sv jice_ram_fifo.sv jice_cmac_chain.sv jice_cmac_chain_fv.sv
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
