# Proof of the crypto core's pending-FIFO room bound (PendRoom_A of jice_gcm_pend_fv: a
# look-aside block never finds the GHASH pending FIFO full) at body-controller (q = 2, L = 2)
# (complete: abc pdr, unbounded; zonal-gateway in pend_room_zgw.sby, whose header explains the
# engine line: scorr and dc2, then pdr with the anytime schedule toggled off). The FIFO entries,
# look-ahead entries and lent-slot register are clock-gated, so the clock is a free input
# (multiclock on).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
bc

[options]
mode prove
multiclock on

[engines]
abc scorr; dc2; pdr -l

[script]
bc: read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_ghash_pkg.sv jice_gcm_core_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_spill_reg.sv jice_rr_arb.sv jice_gcm_lend.sv jice_gf128_mul.sv jice_ghash_lookahead.sv jice_ghash.sv jice_gcm_pend_fv.sv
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
