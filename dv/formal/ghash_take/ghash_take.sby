# Proof of the inline GHASH take of jice_ghash (InlTake_A: an offered inline block is always
# taken) at body-controller (q = 2, L = 2) and zonal-gateway (q = 4, L = 4) (complete: abc pdr,
# unbounded). The look-ahead entries are clock-gated, so the clock is a free input (multiclock
# on). Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
bc
zgw

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
bc: read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_ghash_pkg.sv jice_clk_gate.sv jice_gf128_mul.sv jice_ghash_lookahead.sv jice_ghash.sv jice_ghash_take_fv.sv
zgw: read_slang -DJICE_NO_ASSERT -I. -G Cfg=jice_cfg_pkg::JiceCfgZonalGateway jice_cfg_pkg.sv jice_pkg.sv jice_ghash_pkg.sv jice_clk_gate.sv jice_gf128_mul.sv jice_ghash_lookahead.sv jice_ghash.sv jice_ghash_take_fv.sv
prep -top jice_ghash_take_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/ghash/jice_ghash_pkg.sv
../../../rtl/common/jice_clk_gate.sv
../../../rtl/ghash/jice_gf128_mul.sv
../../../rtl/ghash/jice_ghash_lookahead.sv
../../../rtl/ghash/jice_ghash.sv
jice_ghash_take_fv.sv
