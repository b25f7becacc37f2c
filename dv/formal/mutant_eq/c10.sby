# formal-timeout: 1200
# Equivalence of the mutant c10 of dv/mutants/mutants.tsv (jice_ctx_hpow: reset value of issued_q
# 1 instead of 0) with the original, at body-controller (bc, the configuration of its test) and
# zonal-gateway (zgw): a miter of the two copies from one reset (complete: abc pdr, unbounded).
# The power registers are clock-gated, so the clock is a free input (multiclock on). "pdr -l"
# toggles off the anytime schedule that sby selects, whose wall-clock slices make the run time
# follow the load (formal proofs document, "Method"): at zonal-gateway the file took 106 s of
# CPU time, against 139 s on the anytime schedule. Among the longest files: the header line
# above, the default limit, makes dv/formal/run_formal start it first.
# dv/formal/run_formal writes the mutated copy first (make_copies).
[tasks]
bc
zgw

[options]
mode prove
multiclock on

[engines]
abc pdr -l

[script]
bc: read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_clk_gate.sv jice_ctx_hpow.sv c10.sv jice_ctx_hpow_eq_fv.sv
zgw: read_slang -DJICE_NO_ASSERT -I. -G Cfg=jice_cfg_pkg::JiceCfgZonalGateway jice_cfg_pkg.sv jice_pkg.sv jice_clk_gate.sv jice_ctx_hpow.sv c10.sv jice_ctx_hpow_eq_fv.sv
prep -top jice_ctx_hpow_eq_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/common/jice_clk_gate.sv
../../../rtl/ctx/jice_ctx_hpow.sv
../../../build/formal/mutant_eq/c10.sv
jice_ctx_hpow_eq_fv.sv
