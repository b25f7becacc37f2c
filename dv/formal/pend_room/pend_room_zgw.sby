# Proof of the crypto core's pending-FIFO room bound (PendRoom_A of jice_gcm_pend_fv: a
# look-aside block never finds the GHASH pending FIFO full) at zonal-gateway (q = 4, L = 4)
# (complete: abc pdr, unbounded). Engine: ABC's signal correspondence (scorr, 167 to 135 latches)
# and dc2, both preserving the property, then pdr on its fixed schedule: sby adds "-v -l" to
# pdr, and the "-l" given here toggles ABC's anytime schedule off again. That schedule times out
# and restarts pdr passes on ABC's clock, which counts wall-clock time, so the work done and the
# run time changed with the load (76 to 987 s of CPU time with 2,214 latches, before the wrapper
# left the H-power data free; one CI run past a 3,600 s limit). On the fixed schedule every run
# takes the same steps (an invariant of 496 clauses at frame 31): 38 to 45 s of CPU time.
# The FIFO entries, look-ahead entries and lent-slot register are clock-gated, so the clock is a
# free input (multiclock on).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
zgw

[options]
mode prove
multiclock on

[engines]
abc scorr; dc2; pdr -l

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
