# Equivalence of the mutant c15 of dv/mutants/mutants.tsv (jice_wdma_agen: the default of
# split_left_d 0 instead of split_left_q) with the original, at body-controller (the
# configuration of its test): a miter of the two copies from one reset (complete: k-induction,
# smtbmc yices, depth 4). split_left_q is clock-gated, so the clock is a free input (multiclock
# on).
# dv/formal/run_formal writes the mutated copy first (make_copies).
[options]
mode prove
multiclock on
depth 4

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_dma_pkg.sv jice_wdma_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_wdma_agen.sv c15.sv jice_wdma_agen_eq_fv.sv
prep -top jice_wdma_agen_eq_fv

[files]
../../../rtl/common/jice_assert.svh
../../../rtl/pkg/jice_cfg_types.svh
../../../rtl/pkg/jice_cfg_pkg.sv
../../../rtl/pkg/jice_pkg.sv
../../../rtl/dma/jice_dma_pkg.sv
../../../rtl/dma/jice_wdma_pkg.sv
../../../rtl/dma/jice_wdma_types.svh
../../../rtl/common/jice_clk_gate.sv
../../../rtl/common/jice_gated_reg.sv
../../../rtl/common/jice_fifo.sv
../../../rtl/dma/jice_wdma_agen.sv
../../../build/formal/mutant_eq/c15.sv
jice_wdma_agen_eq_fv.sv
