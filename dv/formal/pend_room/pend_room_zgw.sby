# formal-timeout: 3600
# Proof of the crypto core's pending-FIFO room bound (PendRoom_A of jice_gcm_pend_fv: a
# look-aside block never finds the GHASH pending FIFO full) at zonal-gateway (q = 4, L = 4)
# (complete: abc pdr, unbounded; 76 to 987 s of CPU time across runs, a file of its own with a
# limit of 3,600 s of wall time, as a loaded machine took it past the default 1,200 s once).
# The FIFO entries, look-ahead entries and
# lent-slot register are clock-gated, so the clock is a free input (multiclock on).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
zgw

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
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
