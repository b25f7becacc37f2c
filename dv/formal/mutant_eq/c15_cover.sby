# Cover run of the c15 equivalence miter (jice_wdma_agen_eq_fv, body-controller): a burst of a
# multi-burst segment leaves, and a burst is held with the copies' split_left_d differing
# (bounded, smtbmc yices; reached in steps 7 and 15 of 20). The miter's assertions, which c15.sby
# proves for the same wrapper and files, are assumed here (chformal -assert2assume): an
# invariant of every reachable state removes no reachable trace, so each cover point is reached
# exactly when it is without them, and the solver gets the copies' register equality at every
# step (with the assertions left as they were, the steps past 11 took minutes each).
# dv/formal/run_formal writes the mutated copy first (make_copies).
[options]
mode cover
multiclock on
depth 20

[engines]
smtbmc yices

[script]
read_slang -DJICE_NO_ASSERT -I. jice_cfg_pkg.sv jice_pkg.sv jice_dma_pkg.sv jice_wdma_pkg.sv jice_clk_gate.sv jice_gated_reg.sv jice_fifo.sv jice_wdma_agen.sv c15.sv jice_wdma_agen_eq_fv.sv
prep -top jice_wdma_agen_eq_fv
chformal -assert -assert2assume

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
