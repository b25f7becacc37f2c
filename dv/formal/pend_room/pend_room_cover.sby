# formal-timeout: 1200
# Cover run of the pending-FIFO wrapper (jice_gcm_pend_fv): the pending FIFO one entry below
# full (PendDepth - 1 blocks, the most the bound allows), at body-controller and zonal-gateway
# (bounded, smtbmc yices, 60 steps; reached in step 21 and step 33). The longest file of the
# suite (zonal-gateway 133 to 168 s of CPU time): the header line above, the default limit, makes
# dv/formal/run_formal start it first.
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
bc
zgw

[options]
mode cover
multiclock on
depth 60

[engines]
smtbmc yices

[script]
bc: read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_ghash_pkg.sv jice_gcm_core_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_spill_reg.sv jice_rr_arb.sv jice_gcm_lend.sv jice_gf128_mul.sv jice_ghash_lookahead.sv jice_ghash.sv jice_gcm_pend_fv.sv
zgw: read_slang -DJICE_NO_ASSERT -I. -G Cfg=jice_cfg_pkg::JiceCfgZonalGateway jice_cfg_pkg.sv jice_pkg.sv jice_ghash_pkg.sv jice_gcm_core_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_spill_reg.sv jice_rr_arb.sv jice_gcm_lend.sv jice_gf128_mul.sv jice_ghash_lookahead.sv jice_ghash.sv jice_gcm_pend_fv.sv
prep -top jice_gcm_pend_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/ghash/jice_ghash_pkg.sv
../../../rtl/core/jice_gcm_core_pkg.sv
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_fifo.sv
../../../rtl/common/jice_spill_reg.sv
../../../rtl/common/jice_rr_arb.sv
../../../rtl/core/jice_gcm_lend.sv
../../../rtl/ghash/jice_gf128_mul.sv
../../../rtl/ghash/jice_ghash_lookahead.sv
../../../rtl/ghash/jice_ghash.sv
jice_gcm_pend_fv.sv
