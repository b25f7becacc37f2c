# Cover run of the inline GHASH take wrapper (jice_ghash_take_fv): the inline look-ahead full
# while a block arrives, at body-controller and zonal-gateway (bounded, smtbmc yices, 24 steps).
# Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[tasks]
bc
zgw

[options]
mode cover
multiclock on
depth 24

[engines]
smtbmc yices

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
