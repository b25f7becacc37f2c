# Cover run of the c10 equivalence miter (jice_ctx_hpow_eq_fv, body-controller): the copies
# differ in the cycle after reset, a product request is taken, the computation ends (bounded).
[options]
mode cover
multiclock on
depth 40

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_clk_gate.sv jice_ctx_hpow.sv c10.sv jice_ctx_hpow_eq_fv.sv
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
