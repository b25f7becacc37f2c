=====================
Deliberate test bugs
=====================

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to its own copy of the
repository (``build/mutants/<id>``, never to the product) and runs the test named for it there. A
kill is a failing test; a build error or a wall-clock time-out is not a kill. These are
deliberate test bugs, chosen by hand to check that the tests bite; the full set of 30 faults
drawn at random across the units is not built yet (``known-issues.rst``).

====  ========  ===========================  =============================================  ====================  ======
Id    Class     File                         Fault                                          Test                  Result
====  ========  ===========================  =============================================  ====================  ======
m1    datapath  rtl/aes/jice_aes_pkg.sv      xtime reduction constant 0x1b becomes 0x1d     dv/unit/aes           killed
m2    datapath  rtl/ghash/jice_gf128_mul.sv  the x^2 term of the reduction becomes x^3      dv/unit/ghash         killed
m3    datapath  rtl/fmt/jice_fmt_item.sv     counter increment over 128 bits, not inc32     dv/top/top_directed   killed
m4    control   rtl/tag/jice_tag.sv          tag mask keeps one byte past the tag length    dv/top/top_directed   killed
m5    control   rtl/dma/jice_wdma_wdata.sv   write strobes all ones on every beat           dv/unit/wdma          killed
m6    control   rtl/common/jice_rr_arb.sv    round-robin priority never moves               dv/formal/rr_arb      killed
====  ========  ===========================  =============================================  ====================  ======

Result of the last ``make mutants``: 6 killed, 0 survived.
