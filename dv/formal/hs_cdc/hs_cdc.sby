# Proof of jice_hs_cdc with T = logic [7:0], both clocks free (multiclock on; complete: abc pdr,
# unbounded). Run from this directory (dv/formal/run_formal does): [files] paths are relative to it.
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DJICE_NO_ASSERT jice_sync.sv jice_hs_cdc.sv jice_hs_cdc_fv.sv
prep -top jice_hs_cdc_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/common/jice_sync.sv
../../../rtl/common/jice_hs_cdc.sv
jice_hs_cdc_fv.sv
