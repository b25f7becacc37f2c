========
Coverage
========

``make coverage`` (``dv/bin/run_coverage``) measures the line and branch coverage of the RTL and
the cover points of the test plan over the top-level tests. The target is the requirements':
90 % of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover
points.

What is run
===========

The testbench ``tb_jice_top`` is built once per shipped configuration from the union of the file
lists and flags of the tests' ``test.conf`` (the error and flush tests add the idle probe
``jice_idle_bind``), with the flags of ``dv/bin/run_test`` (``--assert``, ``--x-assign unique``,
``--x-initial unique``), plus Verilator ``--coverage-line --coverage-user``, with
``VERILATOR_JOBS`` C++ build jobs (at most eight when unset). The model goes to
``build/cov/model_<config>/``. These tests then run on it, up to four at once (``COV_JOBS``), with
the plusargs of their own ``test.conf``, ``+verilator+rand+reset+2`` and
``+verilator+seed+N`` (N the test's ``+seed``, as ``dv/bin/run_test``), each writing
``build/cov/<test>/coverage.dat``:

================  ======================  ==========================================================
Configuration     Tests                   Content
================  ======================  ==========================================================
zonal-gateway     top_directed            registers, key-load port, every key size, direction, tag
                                          length, malformed descriptors, flush
                  top_random              random jobs, backpressure, key installs under traffic
                  top_errors              SLVERR and DECERR on every beat position of every job
                                          phase, random errors in random traffic
                  top_flush               a queue flushed again and again beside random traffic
                  top_reset               reset under traffic
                  top_lists               gather and scatter list checks
                  top_vectors             the AES-GCM vector file
                  top_inline_vectors,     the inline port: MACsec vectors, random frames with
                  top_inline_random,      look-aside traffic, start and end errors, replay window
                  top_inline_errors,
                  top_inline_replay
                  top_keys_rotate         installs, re-installs and zeroizes under traffic
                                          (``cg_keyload``)
                  top_keys_hpow           installs during the H-power computation (``cg_hpow``)
body-controller   the same but            same tests, seeds of the ``_bc`` test directories
                  top_vectors and
                  top_keys_hpow, ``_bc``
================  ======================  ==========================================================

``COV_ZGW_TESTS`` and ``COV_BC_TESTS`` replace the lists for a partial run (an empty list
leaves its configuration out), ``COV_OUT`` the output folder. A partial run checks the same goals
on what it ran and never ends with ``COVERAGE all goals met``. A test passes by the rule of ``dv/bin/run_test`` (exit code 0, a ``TEST PASSED``
line, no ``TEST FAILED`` or ``%Error`` line) and must also write its ``coverage.dat``; the
wall-clock limit of each test is twice that of its ``test.conf``. ``verilator_coverage --write``
merges the files into ``build/cov/merged.dat``, and ``--write-info`` turns that into the LCOV
file ``build/cov/merged.info``.

What is reported
================

* Line coverage (LCOV ``DA`` records) and branch coverage (LCOV ``BRDA`` records: each arm of an
  ``if``/``else`` and each ``case`` item, which Verilator 5 emits with ``--coverage-line``) of the
  files under ``rtl/`` only; the testbench, the reference model and the Verilator library under
  ``dv/`` and elsewhere are left out. A line or branch compiled in both configurations counts
  once and is covered when either configuration hits it. Figures are given per unit folder of
  ``rtl/`` and in total.
* Cover points: every bin and cross bin of the covergroups of ``dv/env/jice_coverage.svh`` and
  ``dv/env/jice_inl_coverage.svh`` (points of type ``covergroup`` in ``coverage.dat``), per
  covergroup and in total. A bin of the same name in both configurations counts once.

The script prints ``UNIT`` lines, ``COVERAGE branch <pct> target 90 MET|MISSED``,
``COVERAGE line <pct> target 90 MET|MISSED``, ``COVERPOINTS`` lines, the excluded bins with their
reasons, ``COVERAGE user <pct>`` and the first 60 missed bins (``COVERPOINT MISSED``; all of
them in ``build/cov/missed_bins.txt``), and keeps them in ``build/cov/summary.txt``. It exits
non-zero when a build or a test fails, when ``verilator_coverage`` fails, when a figure cannot
be read from the merged data, when a section of the report is missing (a covergroup of the test
plan's cover points with no bin in the data, a unit folder of ``rtl/`` holding a module without
its ``UNIT`` line: a ``SECTION MISSING`` line each), or when a goal is missed: line or branch
coverage below 90 %, or a cover-point bin not hit and not excluded. Each missed goal has a
``GOAL MISSED`` line; the run ends with ``COVERAGE all goals met``, ``COVERAGE FAILED`` or, for a
partial run that missed nothing, ``COVERAGE partial run``.

Exclusions
==========

No line, branch, file or unit is excluded from the figures below. One cover-point bin is
excluded, with the reason printed by the script: ``cg_inl_flags.cp_flag.ctx_err`` (the inline
CTX_ERR flag; the tests of the run inject no context-word error: ``top_keys_ecc`` does, through
its RAM backdoor, and is not in the lists).

Results
=======

Failure path, checked on a small run (``COV_ZGW_TESTS="" COV_BC_TESTS=top_smoke_bc``): the
script built the body-controller model, ran the test, printed every section, three ``GOAL
MISSED`` lines (line 84.4 %, branch 80.8 %, 239 bins) and ``COVERAGE FAILED``, and exited 1;
with both lists empty it exited 1 on "no coverage.dat was written"; with a covergroup name
added to its required list that the data does not hold it printed ``SECTION MISSING`` for it.

The figures below are from a run before the key tests joined the lists and before the key-load
covergroups existed; the full run has not been repeated since. One run of the script with the
test lists of that time (``COV_JOBS=3``, on a machine loaded by other
builds): the coverage builds took 509 s (zonal-gateway) and 554 s (body-controller), the whole
run 1,310 s. Every test passed but ``top_inline_random`` at zonal-gateway, which stopped on its
own check "no inline frame in the port at the reset" (the test resets after its frame, job and
key-rotation threads have ended and expects frames still in the port; in this run none were
left); its coverage data up to that point is merged. The run exited 1 with ``GOAL MISSED: 35
cover-point bins``: all 35 are crosses of ``cg_inl_frame`` (mode x direction x length residue x
key size).

=========  ======================  ======================
Unit       Line                    Branch
=========  ======================  ======================
aes        73.3 % (299/408)        81.9 % (190/232)
common     97.0 % (161/166)        96.0 % (190/198)
core       100.0 % (101/101)       100.0 % (76/76)
ctx        99.4 % (353/355)        97.7 % (125/128)
dma        99.7 % (678/680)        100.0 % (248/248)
fmt        98.1 % (423/431)        97.4 % (151/155)
ghash      97.8 % (265/271)        96.6 % (168/174)
inline     100.0 % (572/572)       100.0 % (532/532)
regs       97.7 % (459/470)        95.7 % (90/94)
sched      99.8 % (637/638)        99.6 % (268/269)
tag        100.0 % (14/14)         100.0 % (10/10)
top        100.0 % (10/10)         100.0 % (6/6)
**Total**  **96.5 % (3972/4116)**  **96.8 % (2054/2122)**
=========  ======================  ======================

Both totals meet the 90 % target (``COVERAGE line 96.5 target 90 MET``,
``COVERAGE branch 96.8 target 90 MET``). Cover points: 339 of 375 bins hit (cg_crypto 76/76,
cg_iv 19/19, cg_layout 16/16, cg_lengths 64/64, cg_status 31/31, cg_inl_events 2/2,
cg_inl_flags 7/8 with ctx_err excluded, cg_inl_frame 124/159).

Unit folder ``aes`` is below the target on its own: its unhit lines are in
``rtl/aes/jice_aes_pkg.sv``, functions that build constants at elaboration, which Verilator
instruments but never runs in simulation. ``build/cov/merged.info`` lists every unhit line.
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
