========
Coverage
========

``make coverage`` (``dv/bin/run_coverage``) measures the line and branch coverage of the RTL and
the cover points of the test plan over the top-level tests. The target is the requirements':
90 % of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover
points.

What is run
===========

The testbench ``tb_jice_top`` is built once per shipped configuration with the same file lists,
top module and flags as ``dv/bin/run_test`` (``--assert``, ``--x-assign unique``,
``--x-initial unique``), plus Verilator ``--coverage-line --coverage-user``. The model goes to
``build/cov/model_<config>/``. These tests then run on it with the plusargs of their own
``test.conf`` and ``+verilator+rand+reset+2``, each writing ``build/cov/<test>/coverage.dat``:

================  =================  ===============================================
Configuration     Tests              Content
================  =================  ===============================================
zonal-gateway     top_directed       registers, key-load port, every key size, direction, tag length
                  top_random         random jobs, backpressure, key installs under traffic
                  top_errors         SLVERR and DECERR at every job phase beside clean jobs
                  top_reset          reset under traffic
body-controller   the same four,     same tests, seeds of the ``_bc`` test directories
                  ``_bc`` suffix
================  =================  ===============================================

A test passes by the rule of ``dv/bin/run_test`` (exit code 0, a ``TEST PASSED`` line, no
``TEST FAILED`` or ``%Error`` line) and must also write its ``coverage.dat``; the wall-clock limit
of each test is twice that of its ``test.conf``. ``verilator_coverage --write`` merges the eight
files into ``build/cov/merged.dat``, and ``--write-info`` turns that into the LCOV file
``build/cov/merged.info``.

What is reported
================

* Line coverage (LCOV ``DA`` records) and branch coverage (LCOV ``BRDA`` records: each arm of an
  ``if``/``else`` and each ``case`` item, which Verilator 5 emits with ``--coverage-line``) of the
  files under ``rtl/`` only; the testbench, the reference model and the Verilator library under
  ``dv/`` and elsewhere are left out. A line or branch compiled in both configurations counts
  once and is covered when either configuration hits it. Figures are given per unit folder of
  ``rtl/`` and in total.
* Cover points: every bin and cross bin of the covergroups of ``dv/env/jice_coverage.svh``
  (points of type ``covergroup`` in ``coverage.dat``), per covergroup and in total. A bin of the
  same name in both configurations counts once.

The script prints ``UNIT`` lines, ``COVERAGE branch <pct> target 90 MET|MISSED``,
``COVERAGE line <pct> target 90 MET|MISSED``, ``COVERPOINTS`` lines and ``COVERAGE user <pct>``,
and keeps them in ``build/cov/summary.txt``. It exits non-zero when a build or a test fails, when
``verilator_coverage`` fails, or when a figure cannot be read from the merged data. A missed
target is printed as ``MISSED``, not turned into a failure of the run.

Exclusions
==========

None. No line, branch, file or unit is excluded from the figures below.

Results
=======

Two runs of ``make coverage`` on this tree gave the same figures; every test passed in both. The
coverage builds took 104 s to 112 s (zonal-gateway) and 97 s to 103 s (body-controller) with
``-j 8``, the eight tests 0 s to 9 s each, and the whole run 235 s to 248 s.

=========  ======================  ======================
Unit       Line                    Branch
=========  ======================  ======================
aes        72.9 % (299/410)        81.9 % (190/232)
common     97.6 % (207/212)        96.8 % (245/253)
core       100.0 % (91/91)         100.0 % (66/66)
ctx        97.9 % (184/188)        96.9 % (63/65)
dma        100.0 % (598/598)       100.0 % (320/320)
fmt        98.0 % (389/397)        97.0 % (130/134)
ghash      97.4 % (226/232)        97.8 % (267/273)
regs       100.0 % (350/350)       100.0 % (70/70)
sched      98.3 % (525/534)        98.9 % (183/185)
tag        100.0 % (14/14)         100.0 % (10/10)
top        100.0 % (1/1)           100.0 % (2/2)
**Total**  **95.3 % (2884/3027)**  **96.0 % (1546/1610)**
=========  ======================  ======================

Both totals meet the 90 % target (``COVERAGE line 95.3 target 90 MET``,
``COVERAGE branch 96.0 target 90 MET``). Cover points: 206 of 206 bins hit (cg_crypto 76/76,
cg_iv 19/19, cg_layout 16/16, cg_lengths 64/64, cg_status 31/31).

Unit folder ``aes`` is below the target on its own. All 111 of its unhit lines are in
``rtl/aes/jice_aes_pkg.sv``: functions that build constants at elaboration (latency and width
helpers, the isomorphism matrices and their check, Rcon, the round-control table and its check),
which Verilator instruments but never runs in simulation, and ``jice_aes_sbox``, which no module
calls. The other unhit lines are in ``jice_gf128_mul`` (6, an elaboration helper),
``jice_sched_list`` (9), ``jice_fmt_ivh`` (8), ``jice_fifo`` (3), ``jice_ctx`` (3),
``jice_hs_cdc`` (2) and ``jice_ctx_hpow`` (1); ``build/cov/merged.info`` lists them by line.
These lines are still counted: they are not excluded.

What is not measured
====================

* Toggle coverage (``--coverage-toggle``): not built; it makes the build much slower.
* Expression and FSM coverage (``--coverage-expr``, ``--coverage-fsm``): not built.
* Per-configuration figures: the two configurations are merged, so a line hit in only one
  configuration counts as covered.
* Unit-level testbenches: only the top-level tests above contribute; ``make test`` runs more.
* Formal proofs (``make formal``) and the mutant run (``make mutants``) are separate targets and
  add nothing to these figures.
* The 10,000-job random run (``make regress``) is not part of the coverage run.
