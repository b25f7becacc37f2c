=========
Test plan
=========

This plan maps the features of the specification (``architecture.rst``, ``programming.rst``,
``registers.rst``) to cover points and to the top-level tests that exercise them. The tests are
written from the specification; expected values come from the reference model ``jice_ref_pkg``
(``dv/model``) and, for the vector test, from the vector file, never from the design. Unit
testbenches (``dv/unit``) are described with their units.

Environment
===========

The top-level testbench ``dv/top/tb_jice_top.sv`` instantiates ``jice_top`` of the configuration
of its file list (test directories ``top_*`` zonal-gateway, ``top_*_bc`` body-controller) with a
500 MHz core clock (2 ns) and a 100 MHz APB clock (10 ns). The environment
``dv/env`` (package ``jice_env_pkg``, plain classes, one per file, no UVM) holds:

* ``jice_apb_master``: APB4 transfers with PSLVERR expectations; protocol properties in
  ``jice_apb_if``.
* ``jice_axi_slave`` over ``jice_axi_mem``: byte-addressed memory with fixed or random read
  latency, R beats out of order across IDs (optionally interleaved), W accepted ahead of AW, B
  out of order across IDs, random backpressure on AR, AW and W and random gaps on R and B, and
  SLVERR/DECERR on beats that touch an error range (or on the whole burst). Every strobed write
  byte must lie in a registered write region (output, tag, completion ring): a stray write fails
  the test.
* ``jice_axi_checker``: AXI4 properties of the master port (stable payloads, INCR bursts of at
  most 16 beats within a 4 KiB page, size, cache, protection, lock and QoS values, AWID 0, read
  IDs below MaxReadBursts, at most MaxReadBursts reads outstanding, WLAST on the last beat, write
  strobes within the lanes of the beat address, valids low in reset) and of the memory side
  (stable R and B, RLAST, responses only for outstanding IDs, B only after the last W beat).
* ``jice_kl_driver``: key-load requests with random response backpressure; checks op, context
  and status of each response. ``jice_kl_if`` carries the valid/ready properties.
* ``jice_axis_idle_agent`` and ``jice_axis_idle_checker``: the inline port is not built; the
  ingress must never show TREADY and the egress never TVALID.
* ``jice_sw``: the software driver of the programming model (rings, doorbells, polling of Q_CPL
  or waiting on the interrupt, completion records, IRQ_STATUS, ERR_INFO, flush).
* ``jice_scoreboard``: per job, the model's predicted outcome from the memory image as posted;
  checks of the completion record (and that a slot the engine could not write stays unchanged),
  output bytes, written tag or untouched tag buffer, 32 guard bytes around every buffer, and that
  every data and tag write had its B response before the completion record write started.
  During a key install on the job's context every possible key state gives one predicted
  outcome, and the job must match one of them completely (a job never mixes keys).
* ``jice_coverage``: the covergroups below, sampled per checked job.

Every test has a cycle watchdog (``+max_cycles`` overrides it) and ends with ``TEST PASSED`` or
``TEST FAILED``; the runner builds with random initial state and runs with
``+verilator+rand+reset+2``. ``+seed=N`` seeds the generators; each test directory fixes its seed.

Cover points
============

=========================  ========================================================  =========
Cover point                Bins                                                      Group
=========================  ========================================================  =========
key size x kind x tag      {128, 192, 256} x {encrypt, decrypt, GMAC} x {4, 8,       cg_crypto
                           12..16}
AAD, text block residue    ceil(len/16) mod q for AAD and text, crossed (q =         cg_lengths
                           GhashLanes of jice_cfg_pkg)
partial last block         AAD and text length mod 16: full, 1..15                   cg_lengths
empty AAD, empty text      crossed                                                   cg_lengths
IV length class            12 bytes, below 12, 13..16 (inline, hashed), over 16      cg_iv
                           (pointer), crossed with the key size
form and alignment         compact or gather, a buffer off a 16-byte boundary or     cg_layout
                           not; segments per list 1..8
status, detail             every status code; every malformed detail 1..7            cg_status
error phase                descriptor, list, IV, AAD, text, expected tag, output     cg_status
                           write, tag write, completion write
queue                      0..NumQueues-1                                            cg_status
=========================  ========================================================  =========

The crypto, length and IV groups are sampled only for jobs that ran the cipher (ST_OK or
ST_AUTH_FAIL). ``get_inst_coverage()`` of each group is printed at the end of every test; with
``--coverage-user`` the bins and crosses go to ``coverage.dat``.

Features and tests
==================

=================================  ===========================================  ===============
Feature (specification)            Cover points, checks                         Tests
=================================  ===========================================  ===============
GCM encryption, decryption, GMAC   key size x kind x tag; output, tag, record   top_smoke,
(NIST SP 800-38D), all key sizes                                                top_directed,
and tag lengths                                                                 top_random,
                                                                                top_vectors
Empty jobs, GMAC-only jobs         empty AAD x empty text; GMAC with 0..300 B   top_directed
                                   AAD
AAD and text of every residue      residue cross, partial blocks 1..16 bytes    top_directed,
mod q with partial last blocks                                                  top_random
IV lengths 1..64, J0 from GHASH    IV class; lengths 1, 8, 12, 13, 16, 17, 64   top_directed,
                                                                                top_random,
                                                                                top_vectors
inc32 counter wrap                 IVs solved for J0 ending in 0xfffffffc..f    top_directed
Tag check (ST_AUTH_FAIL)           forged tags of 4, 8, 13, 16 bytes; "fail"    top_directed,
                                   vectors; output holds the plaintext          top_random,
                                                                                top_vectors
Descriptor checks (ST_MALFORMED)   detail 1 (word 0, word 1, word 7), 2 (0,     top_directed,
                                   67, 69), 3, 5, 6 (each pointer), 7 (list        top_vectors
                                   pointer, nine entries, zero length, sums
                                   past and short); ERR_INFO, ERR_IDX; IV 0
                                   and 65 bytes from the vector file
No key (ST_NO_KEY)                 never installed, zeroize one, zeroize all    top_directed
Gather and scatter lists           1..8 unaligned segments per list, mixed      top_directed,
                                   counts per list                              top_random
Bus errors (ST_RD_ERR,             every phase with SLVERR or DECERR; first     top_errors
ST_WR_ERR, ST_DESC_RD_ERR)         and last byte of AAD, text and output;
                                   ERR_INFO; the next job of the queue and a
                                   job of the other queue correct; random
                                   jobs after
Completion after data              B of every data and tag write before the     every test
                                   completion record write
Key install and rotation           installs under traffic on contexts in use;   top_random,
                                   one key state per job                        top_directed
Key-load port responses            KLR_BAD_OP, KLR_BAD_SIZE (and KLR_BAD_CTX    top_directed
                                   where NumContexts < 256)
Registers                          ID, VERSION, CONFIG; PSLVERR on unmapped,    top_directed,
                                   unaligned, read-only, partial-strobe and     top_reset
                                   ring-while-enabled writes and on an
                                   illegal ring size; COAL; STATUS; reset
                                   values
Interrupts                         IRQ_STATUS CPL, ERR and AUTH bits against    top_smoke,
                                   the completions; irq_o against IRQ_ENABLE;   top_directed,
                                   W1C clear; waiting on irq_o (top_smoke)      top_random,
                                                                                top_errors,
                                                                                top_vectors
Queue flush                        flush while the other queue runs: taken      top_directed
                                   jobs complete, the others leave no trace,
                                   CONS = CPL = PROD, FLUSHED
Multiple queues, WRR               all queues with weights 1..4 in random       top_random,
                                   traffic                                      top_perf
Backpressure, memory latency       random ready and gaps on every channel,      top_random,
                                   latency 1..60 cycles, out-of-order R and B   top_errors,
                                                                                top_reset
Reset under traffic                both resets with reads and writes in         top_reset
                                   flight; clean state and clean jobs after
Random initial state               +verilator+rand+reset+2 in every run         every test
AXI4 protocol                      jice_axi_checker properties                  every test
Performance targets                PERF lines (below)                           top_perf
=================================  ===========================================  ===============

Performance measurement
=======================

``top_perf`` runs against a memory with a fixed 50-cycle read latency and no backpressure and
prints one line per target, ``PERF <name> <measured> <target> MET|MISSED``:

* AES-256-GCM, 4 KiB text and 32 bytes of AAD per job, 16 jobs across the queues: output W beats
  divided by the cycles from the first to the last output beat (target at least 0.92).
* 64 bytes of text and 16 of AAD per job, a different context and key on every job, eight queues
  of 40 jobs: cycles between completion record writes from the first quarter of the jobs to the
  last tenth (target at most 10).
* Inline latency targets (72 cycles ingress to egress, ICV within 16 cycles): the inline port is
  not built, so both lines print MISSED with that reason. The look-aside analogue, the tag write
  AW after the job's last output W beat, is printed as an INFO line.

A MISSED target is reported, not failed; the test fails only when a measurement could not be
taken.

Vectors
=======

``top_vectors`` runs every case of ``dv/tests/cases/vectors.jsonl`` (or the file given with
``+vectors=PATH``): encryption checked against the file (pass cases) and the model, decryption
with the file's tag (ST_OK and the plaintext for "pass", ST_AUTH_FAIL for "fail"), and
ST_MALFORMED in both directions for an IV of 0 or more than 64 bytes. It prints one line per case
and ``N passed, N failed``. ``make vectors VECTORS=FILE`` calls ``dv/bin/vectors FILE``, which
rewrites the file into the flat form of the parser in ``build/vectors/`` and runs the test
through ``dv/bin/run_test``.

Not covered yet
===============

* Inline stream port (ingress, egress, sideband decode, ICV insert and strip, replay window, PN
  exhaustion): not built. The tests only check that the port stays idle (ingress TREADY and
  egress TVALID low) and ``top_perf`` reports its two targets as MISSED.
* Interrupt coalescing: the COAL register is reserved; only its read-as-zero is checked.
* Detail 4 (context number) and KLR_BAD_CTX cannot occur in the zonal-gateway configuration
  (8-bit context field, 256 contexts); top_directed_bc exercises them.
* The body-controller configuration runs top_smoke, top_directed, top_errors, top_random and
  top_reset (directories ``*_bc``, same tests and checks). top_vectors and top_perf run on the
  zonal-gateway configuration only: the vector file has AES-192 cases, which body-controller
  does not build, and the performance targets are those of the zonal gateway.
* WRR weights are exercised but the share of starts per queue is not measured.
* test_en_i (scan) stays low in every test.
* A key install landing during the H-power computation of another install, and zeroize under
  traffic, are not directed cases; installs under traffic come at random times in top_random.
* Reset of one clock domain alone is not tested (both resets are asserted together, as the
  integration guide requires at power-up).
* The 10,000-job acceptance run is not part of CI: ``top_random`` runs a few hundred jobs on a
  fixed seed (``+jobs=N`` runs more).
