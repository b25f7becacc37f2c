# Reachability of the cover points of jice_hs_cdc_fv (multiclock on). Run from this directory.
[options]
mode cover
multiclock on
depth 100

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT jice_sync.sv jice_hs_cdc.sv jice_hs_cdc_fv.sv
prep -top jice_hs_cdc_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_sync.sv
../../../rtl/common/jice_hs_cdc.sv
jice_hs_cdc_fv.sv
