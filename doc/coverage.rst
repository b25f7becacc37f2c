========
Coverage
========

``make coverage`` (``dv/bin/run_coverage``) measures the line and branch coverage of the RTL and
the cover points of the test plan over the top-level test suite. The target is the
requirements': 90 % of the RTL's lines and branches, every exclusion with a reason, and the test
plan's cover points.

What is run
===========

The testbench ``tb_jice_top`` is built four times, each model once, from the union of the file
lists and flags of its tests' ``test.conf`` with the flags of ``dv/bin/run_test`` (``--assert``,
``--x-assign unique``, ``--x-initial unique``), plus Verilator ``--coverage-line
--coverage-user``, into ``build/cov/model_<build>/``:

=============  ================  ===============================================================
Build          Configuration     Tests
=============  ================  ===============================================================
``zgw``        zonal-gateway     top_smoke, top_directed, top_random, top_errors, top_flush,
                                 top_reset, top_lists, top_vectors, top_regs, top_wrr,
                                 top_driver, top_rings, top_inline_vectors, top_inline_random,
                                 top_inline_errors, top_inline_replay, top_inline_cross,
                                 top_inline_upstream, top_inline_xpn, top_keys_rotate,
                                 top_keys_hpow, top_keys_policy, top_keys_ecc,
                                 top_keys_zeroize, top_inline_ecc, top_inline_install,
                                 top_reset_domain, top_cmac_vectors, top_cmac_random
``bc``         body-controller   the same tests (``_bc`` directories, ``top_keys_hpow_bc``
                                 among them) but top_vectors (its vector file has AES-192
                                 cases, which body-controller does not build) and
                                 top_inline_install (a zonal-gateway test only)
``zgw_macro``  zonal-gateway     top_smoke_macro, top_random_macro, top_keys_ecc_macro
``bc_macro``   body-controller   top_smoke_macro_bc, top_random_macro_bc, top_keys_ecc_macro_bc
=============  ================  ===============================================================

The probes and checkers that some tests bind (``jice_idle_bind``, ``jice_ctx_bind``,
``jice_ecc_bind``, ``jice_key_scan_bind``, ``jice_hs_cdc_bind``) only read state, and the driver test's ``JICE_TB_DRIVER`` only adds a
test class and its DPI-C glue, so every test of a configuration shares one model. The tests
with the ASAP7 mappings cannot: ``JICE_ASAP7_MACROS`` and ``JICE_ASAP7_CELLS`` select other
bodies of the RAM wrappers and of the clock gate at compile time (the macro grids of
``jice_ram_1p_asap7`` and ``jice_ram_2p_asap7``, which the plain builds do not compile, and
the ICG cell in place of the latch gate), so they get a model of their own per configuration.
The builds add ``dv/top/jice_cov_dpi.cpp`` and ``+define+JICE_TB_COVERAGE`` (see below). Not
run: the mid-range tests (``top_smoke_mid``, ``top_directed_mid``; not a shipped
configuration), ``top_smoke_seeded_init`` (the smoke test again from another initial state),
``top_inline_errors_steps`` (``top_inline_errors`` again with more counter reads; a known
failure),
``top_perf(_bc)`` (a run with them showed no line, branch or bin that only they hit, so they
would add about 45 s of test time for nothing), ``top_perf_next(_bc)`` (the AES-CMAC and XPN
performance figures) and ``top_inline_continuity(_bc)`` (380,000 cycles at body-controller);
whether these last two hit a line, branch or bin that the list misses was not measured. The
AES-CMAC tests (``top_cmac_vectors``, ``top_cmac_random``), ``top_inline_xpn``,
``top_inline_upstream`` and ``top_rings`` (and their ``_bc`` directories) joined the lists with
the cover points of the AES-CMAC status and detail codes and of the design events.

The four builds and all tests share a pool of ``COV_JOBS`` slots (``TEST_JOBS`` when only it
is set; half the cores, 1 to 4, by default), and the builds take one more token each, so at
most one model builds at a time: a model is built as soon as the build token and a slot are
free and its tests are queued behind it, so the tests of one build run while the next model
builds. Each build runs ``VERILATOR_JOBS`` C++ jobs (default: the cores divided by the slots). The tests run with the plusargs of their own ``test.conf``,
``+verilator+rand+reset+2`` and ``+verilator+seed+N`` (N the test's ``+seed``, as
``dv/bin/run_test``), longest first, each writing ``build/cov/<test>/coverage.dat``; the
wall-clock limit of each is twice that of its ``test.conf``.

A test passes by the rule of ``dv/bin/run_test`` (exit code 0, a ``TEST PASSED`` line, no
``TEST FAILED`` or ``%Error`` line) and must also write its ``coverage.dat``. A test listed as a
known failure (``KNOWN_FAIL``) is judged by the rule of ``dv/bin/run_test`` too: KNOWN-FAIL when
the simulation ended by itself with a failure line, the log matches ``KNOWN_FAIL_MSG`` and every
error line matches it. A failed test ends in ``$fatal``, which stops the simulation before
Verilator writes its coverage data; in the coverage builds (``JICE_TB_COVERAGE``) the testbench
first calls ``jice_cov_write()`` (``dv/top/jice_cov_dpi.cpp``), which writes the data so far,
before the ``$fatal`` of a failed test or of the watchdog (a ``$fatal`` of the environment's
error limit still loses it). So a known failure keeps its coverage: it is counted, and the test
is named in a ``COVERAGE known failures`` line; the run cannot end with ``all goals met``.

``COV_ZGW_TESTS``, ``COV_BC_TESTS``, ``COV_ZGW_MACRO_TESTS`` and ``COV_BC_MACRO_TESTS`` replace
the lists for a partial run (an empty list leaves its build out), ``COV_OUT`` the output folder.
``verilator_coverage --write`` merges the files into ``build/cov/merged.dat``, and
``--write-info`` turns that into the LCOV file ``build/cov/merged.info``.

What is reported
================

* Line coverage (LCOV ``DA`` records) and branch coverage (LCOV ``BRDA`` records: each arm of an
  ``if``/``else``, of a ``?:`` and each ``case`` item, which Verilator 5 emits with
  ``--coverage-line``) of the files under ``rtl/`` only, without the excluded code below; the
  testbench, the reference model and the Verilator library are left out. Figures are given
  per unit folder of ``rtl/`` and in total, three times: for the merged data of both
  configurations (a line or branch compiled in several builds counts once and is covered when
  any build hits it; ``build/cov/merged.info``), and for each configuration alone, from the
  data of its plain and ASAP7 builds (``build/cov/merged_zgw.info``, ``merged_bc.info``; lines
  ``CONFIG zgw UNIT ...``, ``CONFIG zgw COVERAGE line ...``). A configuration's figures count
  only the code elaborated there (the generate blocks of the other configuration have no
  records). The 90 % goals hold for the merged data and for each configuration.
* Cover points: every bin and cross bin of the covergroups of ``dv/env/jice_coverage.svh``,
  ``dv/env/jice_event_coverage.svh`` (the requirements' corner cases as design events, test
  plan section "Cover points") and ``dv/env/jice_inl_coverage.svh``, per configuration and
  covergroup. A bin is hit in a
  configuration when a test of that configuration (plain or ASAP7 build) hits it: the bins of one
  name differ between configurations (block-count residues modulo q, the built key sizes), so a
  bin hit at one configuration does not count for the other.

The script prints ``UNIT`` lines, ``CODE EXCLUDED`` lines, ``COVERAGE branch <pct> target 90
MET|MISSED``, ``COVERAGE line <pct> target 90 MET|MISSED``, ``COVERPOINTS`` lines, the excluded
bins with their reasons, ``COVERAGE user <pct>`` and the first 60 missed bins (``COVERPOINT
MISSED``; all of them in ``build/cov/missed_bins.txt``), and keeps them in
``build/cov/summary.txt``. It fails when a build or a test fails, when ``verilator_coverage``
fails, when a figure cannot be read, when a section is missing (a covergroup of the test plan's
cover points with no bin in the data of a configuration, a unit folder of ``rtl/`` holding a
module without its ``UNIT`` line, an excluded function that is not found, a bin exclusion that
matches no bin: a ``SECTION MISSING`` line each), or when a goal is missed: line or branch
coverage below 90 %, a cover-point bin not hit and not excluded, or excluded code that ran in
simulation (a ``GOAL MISSED`` line each). Exit codes: 0 with ``COVERAGE all goals met`` (a full
run, every test passed, every goal met); 1 with ``COVERAGE FAILED``; 2 when the goals are met but
a test is a known failure (``COVERAGE goals met, but not all tests passed``); 3 for a partial run
that missed nothing (``COVERAGE partial run``).

Exclusions
==========

Code. The bodies of these functions (from ``function`` to ``endfunction``) are left out of the
line and branch figures: each is a constant function whose every call is in a ``localparam``, a
generate-block ``localparam``, an elaboration-time check (``JICE_STATIC_ASSERT``) or another
function of the list. Verilator evaluates them at elaboration and instruments bodies that no
simulated process runs. A hit in one of them fails the run, as the exclusion would then be wrong.

================================  ================================================================
File                              Functions (what they compute)
================================  ================================================================
``rtl/aes/jice_aes_pkg.sv``       ``jice_aes_max_rounds``, ``jice_aes_latency``,
                                  ``jice_aes_max_in_flight``, ``jice_aes_win_words`` (round
                                  counts, latencies, key-window size); ``jice_gf16sq_mul``,
                                  ``jice_mat8_from_cols``, ``jice_aes_iso_mat``,
                                  ``jice_aes_affine_lin``, ``jice_aes_inv_iso_aff_mat``,
                                  ``jice_aes_iso_ok`` (the S-box isomorphism matrices and their
                                  check); ``jice_aes_rcon``, ``jice_aes_rctl_const``,
                                  ``jice_aes_rctl_table``, ``jice_aes_rctl_ok`` (the
                                  key-schedule control table and its check)
``rtl/common/jice_ram_1p_asap7``  ``ceil_div``, ``grid_macros``, ``pick_macro`` (choice of the
``.sv``, ``jice_ram_2p_asap7``    macro grid)
``.sv``
``rtl/common/jice_secded_enc``    ``cover_mask`` (data bits of each check bit); in the decoder
``.sv``, ``jice_secded_dec.sv``   also ``single_syndromes`` (the correctable syndromes)
``rtl/ghash/jice_gf128_mul.sv``   ``first_cut``, ``pow3`` (register boundaries, Karatsuba leaf
                                  counts)
================================  ================================================================

Cover-point bins, each reported with its reason and how many of its bins were hit:

* ``bc:*k192*``: every AES-192 bin at body-controller (``cg_crypto``, ``cg_iv``,
  ``cg_inl_frame``): the configuration builds AES-128 and AES-256 only. (``cg_keyload`` names its
  install bins by their index among the built key sizes, so it has no AES-192 bin there.)
* ``zgw:cg_status.cp_detail.d4``: malformed detail 4 (context number) at zonal-gateway: with 256
  contexts the 8-bit context field cannot name a context that does not exist
  (``top_directed_bc`` reaches it at body-controller).
* ``*:cg_status.cp_status.job_err``: ST_JOB_ERR at both configurations. The crypto core writes
  it only when its tag unit joins a job with another job's entry, an internal sequence error
  that the core's senders never cause (assertion ``JoinJob_A``); no stimulus at the ports can
  reach it. ``dv/unit/cmac_tag`` forces it with that assertion off. (The programming model's
  status table does not list 0x09; the crypto core specification defines it.)

No other line, branch, file, unit or bin is excluded.

Results
=======

One full run of ``make coverage`` with ``COV_JOBS=3`` and ``VERILATOR_JOBS=2``, on the
eight-core machine while other builds (a synthesis run, the mutant run, the 10,000-job
regression and a CI check) kept it at a load of about 15 to 20: the whole run took 1,058 s,
every test passed, and it ended with ``COVERAGE all goals met`` (exit code 0). The times depend
on the load; an earlier run with ``COV_JOBS=4`` took 788 s, and the run of ``make check`` in
``bash .ci/run`` on a clean clone, with nothing else running, took 535 s (the same figures, all
goals met).

=========  ======================  ======================
Unit       Line                    Branch
=========  ======================  ======================
aes        100.0 % (345/345)       100.0 % (245/245)
common     98.0 % (195/199)        97.5 % (237/243)
core       100.0 % (254/254)       100.0 % (229/229)
ctx        100.0 % (525/525)       99.5 % (187/188)
dma        99.7 % (667/669)        100.0 % (218/218)
fmt        100.0 % (500/500)       100.0 % (160/160)
ghash      100.0 % (274/274)       100.0 % (177/177)
inline     100.0 % (569/569)       100.0 % (516/516)
regs       100.0 % (484/484)       99.0 % (97/98)
sched      100.0 % (652/652)       99.6 % (270/271)
tag        100.0 % (62/62)         100.0 % (82/82)
top        100.0 % (1/1)           100.0 % (2/2)
**Total**  **99.9 % (4528/4534)**  **99.6 % (2420/2429)**
=========  ======================  ======================

Both totals meet the 90 % target (``COVERAGE line 99.9 target 90 MET``, ``COVERAGE branch 99.6
target 90 MET``); the excluded functions hold 170 line and 90 branch records, none of them hit.
Cover points: 616 of 669 bins hit, 53 excluded (52 AES-192 bins at body-controller, detail 4 at
zonal-gateway), none missed: at zonal-gateway cg_crypto 76/76, cg_hpow 3/3, cg_inl_events 2/2,
cg_inl_flags 8/8, cg_inl_frame 159/159, cg_iv 19/19, cg_keyload 5/5, cg_layout 16/16,
cg_lengths 64/64, cg_status 30/31; at body-controller cg_crypto 54/76, cg_hpow 3/3,
cg_inl_events 2/2, cg_inl_flags 8/8, cg_inl_frame 60/85, cg_iv 14/19, cg_keyload 4/4,
cg_layout 16/16, cg_lengths 48/48, cg_status 25/25 (the rest excluded). Of them,
``top_inline_cross`` alone hit two zonal-gateway cells of cg_inl_frame that the random frames
of the other inline tests missed (protect, offset 0, one block over a multiple of q, AES-128;
validate, offset 0, the same residue, AES-256).

These figures are of the run above, before cg_status gained the bins of ST_POLICY and ST_CTX_ERR
(``cp_status.policy``, ``cp_status.ctx_err``: two bins more at each configuration, which
``top_keys_policy(_bc)`` and ``top_keys_ecc(_bc)`` are written to reach); ``make coverage`` has
not been run since, so whether they are hit is not measured.

The 6 lines and 9 branches not hit in this run, none excluded, were not itemized again; the
earlier run (788 s, before the common cells were folded into one FIFO and one spill register
and before the context store's faster read path) missed 14 lines and 19 branches, none excluded
(the code is simulated; these arms are counted as misses): the ``flush_i`` arms of ``jice_fifo`` and ``jice_gated_fifo`` (every
instance ties ``flush_i`` low; 7 lines, 9 branches); the ``default`` arms of state-machine cases
(the state registers are reset and only take named states: ``jice_hs_cdc`` source and
destination, ``jice_ctx_hpow``, ``jice_fmt_iv_hash``, ``jice_sched_list_emit``; 5 lines, 2
branches); the
first part of a completion record that crosses a 4 KiB boundary (``jice_wdma_job``, 2 lines:
the completion ring base is 16-byte aligned, so no 16-byte record crosses one); constant arms of
the shipped configurations (the one-lane arm of ``jice_ctx_hpow``, q = 1; the one-descriptor
arm of the prefetch slot in ``jice_sched_fetch``); the scan bypass of ``jice_rst_sync``
(``test_en_i`` stays low in every test); the saturation of ``CTX_ECC_CORR`` (2^32
corrections); and four arms that the tests did not reach (not analysed further): the
round-past arm of the iterative AES loop's round counter, the CDC destination's valid state
held without ``dst_ready_i``, a frame-end response of ``jice_ctx_pn`` held without its ready,
and a PN threshold event of ``jice_regs_core`` while one is pending (``top_inline_errors``
raises a second threshold event and checks that INL_PN_CTX keeps the first; the arm was still
not hit). ``build/cov/merged.info`` lists every record.

What is not measured
====================

* Toggle coverage (``--coverage-toggle``): not built; the requirements ask for lines and
  branches, and it makes the build much slower.
* Expression and FSM coverage (``--coverage-expr``, ``--coverage-fsm``): not built; the
  branch figure covers each arm of the FSMs' ``case`` statements, not their transitions.
* Per-configuration line figures: the builds are merged, so a line hit in one configuration
  counts as covered in both (the cover points are judged per configuration).
* Unit-level testbenches: only the top-level tests above contribute; ``make test`` runs more.
* Formal proofs (``make formal``) and the mutant run (``make mutants``) are separate targets and
  add nothing to these figures.
* The 10,000-job random run (``make regress``) is not part of the coverage run.
