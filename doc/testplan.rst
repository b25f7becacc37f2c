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

The top-level testbench ``dv/top/tb_jice_top.sv`` instantiates ``jice_top`` with ``TbCfg`` of
the test's configuration package ``jice_tb_cfg_pkg`` (``dv/cfg``, picked by ``CONFIG`` in the
test directory: ``top_*`` zonal-gateway, ``top_*_bc`` body-controller, ``top_*_mid`` a mid-range
configuration that is not shipped) with a 500 MHz core clock (2 ns) and a 100 MHz APB clock
(10 ns). The environment, the model and the tests take the configuration from the package's
``Spec*`` values, typed in from the specification's configuration table, never from the RTL
packages; the build fails when ``TbCfg`` differs from them. The reference model and the AXI4
checker take the descriptor, list-entry and completion layouts, the status and detail codes, the
tag-length rule, the reserved masks, the IV limits, the key-load port's field widths, operations,
key sizes and response codes, the usage-policy layout (15 bits), the inline sideband word, modes
and egress status bits, and the AXI4 limits and attributes from ``jice_ref_spec``
(``dv/model``), typed in from the programming model, the inline stream port and the
architecture specification; the AXI4 address and ID widths are ``SpecAddrWidth`` and
``SpecIdWidth`` of the configuration package. The model imports no RTL package. The
environment and the top-level tests (job builder, software driver, scoreboard, key-load driver,
inline agents, vector test) take the same constants under the names ``jice_env_spec_pkg`` gives
them (``ST_*``, ``MAL_*``, ``KL_*``, ``KEY_*``, ``KLR_*``, ``DescBytes``, ``SidebandWidth`` and
so on, each set from ``jice_ref_spec``) and import no RTL package either: the key-load interface
``jice_kl_if`` and the stream interfaces carry plain vectors of the specified widths. The one
place that reads the RTL packages is ``jice_ref_spec_check`` (``dv/model``, instantiated by
``tb_jice_top`` and by the context store and inline unit testbenches' interfaces): at
elaboration it compares every RTL encoding and width that a testbench drives or expects with
the specification's (key sizes, key-load operations, KLR codes, the key-load field widths,
status and detail codes, the policy width and the position of each policy field, the sideband
width and the position of each sideband field, the inline modes, the egress status width and
each flag's bit, ``AddrWidth`` and ``IdWidth``), and a difference stops the build with an error
that names the field (the macros of ``dv/cfg/jice_tb_spec_check.svh``). The read and write DMA
unit testbenches, which do not build the model, type their status and detail codes, field
widths and AXI4 constants in ``jice_tb_dma_cfg_pkg`` and compare them the same way
(``jice_tb_dma_spec_check``). Of the RTL packages the testbenches take only port types (the
structs of the units' ports) and the item kinds of the crypto core's input, an encoding between
two units that the programming model does not define. The AES and crypto-core unit
testbenches type the key-size, status and detail codes they drive and expect from
``jice_ref_spec`` under the RTL's names (hiding the package's) and instantiate
``jice_ref_spec_check`` too. The
environment ``dv/env`` (package ``jice_env_pkg``, plain classes, one per file, no UVM) holds:

* ``jice_apb_master``: APB4 transfers with PSLVERR expectations; protocol properties in
  ``jice_apb_if``.
* ``jice_axi_slave`` over ``jice_axi_mem``: byte-addressed memory with fixed or random read
  latency, R beats out of order across IDs (optionally interleaved), W accepted ahead of AW, B
  out of order across IDs, random backpressure on AR, AW and W and random gaps on R and B, long
  stalls of 100 to 600 cycles on every channel with the random presets (about one per 5,000
  cycles per channel; counted and printed by the error and flush tests), and SLVERR/DECERR on
  beats that touch an error range (or on the whole burst). Every strobed write byte must lie in
  a registered write region (output, tag, completion ring): a stray write fails the test.
* ``jice_axi_checker``: AXI4 properties of the master port (stable payloads, INCR bursts of at
  most 16 beats within a 4 KiB page, size, cache, protection, lock and QoS values, AWID 0, read
  IDs below MaxReadBursts, at most MaxReadBursts reads outstanding, WLAST on the last beat, write
  strobes within the lanes of the beat address, valids low in reset) and of the memory side
  (stable R and B, RLAST, responses only for outstanding IDs, B only after the last W beat). Its
  limits and attribute values are the specification's constants of ``jice_ref_spec``.
* ``jice_kl_driver``: key-load requests, one offered at a time (a request sent while another
  operation is served waits in the port, offered); responses taken on their own with random
  backpressure, paired with the requests in order and checked for op, context and status; the
  cycles of each request's offer and transfer and of its response are kept for the tests.
  ``jice_kl_if`` carries the valid/ready properties and a cycle count.
* ``jice_axis_src_agent``: the inline ingress as a MAC receive path: frames in order, one beat
  per cycle, random idle cycles between frames and, for frames that ask for it, inside them; the
  sideband word on the first beat, random tuser on the others; every beat's cycle recorded.
* ``jice_axis_snk_agent``: the inline egress as a MAC transmit path: random TREADY with long
  stalls (hundreds to thousands of cycles); assembles each frame (tkeep bytes, the null beat,
  tuser of the last beat, the cycle of every beat, the cycles inside the frame with TREADY high
  and no beat) for the inline scoreboard.
* ``jice_axis_checker``: AXI4-Stream properties of the egress (stable payload while not taken,
  tkeep contiguous from byte 0 and full on every beat but the last, tuser zero but on the last
  beat) and the ingress contract the source keeps (tkeep, except with ``+inl_keep_errors``).
* ``jice_inl_scoreboard``: every inline frame predicted by ``jice_ref_inline`` when the test
  queues it (ingress order, so the model's PN and replay state follow the port); each egress
  frame checked byte by byte with its length and status; vector frames also against the file
  (the model must agree with the file too); continuity (no pause inside the egress of every
  frame that the source sent without a pause of its own, also when the port held tready low
  inside it; at the iterative AES every such frame up to InlFrameBytes); the expected frame
  counters of the
  register map; per-frame latencies for ``top_perf``. Installs and zeroizes of a context that
  inline frames use are made between its frames (``jice_env::inline_key_op``), so each frame has
  one predicted outcome; look-aside contexts rotate under traffic as before.
* ``jice_inl_probe_if``: the crypto core's look-aside and inline item handshakes inside
  ``jice_top``, for the cover point of an inline frame entering the core in the middle of a
  look-aside job and for the look-aside share of the core's input in ``top_perf``.
* ``jice_sw``: the software driver of the programming model (rings, doorbells, completions
  found by their PHASE bit with Q_CPL cross-checks, or waiting on the interrupt, completion
  records, IRQ_STATUS, ERR_INFO, flush). A record can be in memory before its B response, so
  Q_CPL may trail the records found (by at most the ring size) but never moves back; a doorbell
  more than the ring size ahead of the last Q_CPL read first reads Q_CPL until it is not, which
  is stricter than the engine's overrun rule (PROD at most the ring size ahead of the records
  whose write has started), so no doorbell of ``jice_sw`` is refused.
* ``jice_scoreboard``: per job, the model's predicted outcome from the memory image as posted;
  checks of the completion record (and that a slot the engine could not write stays unchanged),
  output bytes, written tag or untouched tag buffer, 32 guard bytes around every buffer, and that
  every data and tag write had its B response before the completion record write started.
  Key-load operations form a timeline of key versions per context (key, key size, usage
  policy, the uncorrectable-ECC flag of an injected error), each bounded by its request (offered)
  and its response (taken). The programming model says a job uses the version of the last write
  before its context read, which lies after the job's posting and before its first output or
  tag write (crypto work needs the key), or before its completion record write when the job
  wrote neither; the scoreboard admits exactly the versions such a read can return (a job whose
  output, tag or completion was written before a request: the old version only; posted after a
  response: that version or a later one; in between: either) and predicts each one wholly; the
  job must match one of them completely (a job never mixes keys). It counts the jobs whose
  admitted versions gave different outcomes and which one they matched. Two wrong expectations
  planted in copies of the scoreboard (only the oldest recorded version admitted; only the
  newest) each made ``top_keys_rotate`` fail; neither is in the tree. The model's usage policy
  check (ST_POLICY) and uncorrectable context error (ST_CTX_ERR, taken before ST_NO_KEY) follow
  the programming model's order.
* ``jice_coverage``: the covergroups below, sampled per checked job.

Every test has a cycle watchdog (``+max_cycles`` overrides it) and ends with ``TEST PASSED`` or
``TEST FAILED``; the runner builds with random initial state (``--x-assign unique --x-initial
unique``) and runs every test with ``+verilator+rand+reset+2`` and ``+verilator+seed+N``, N the
run's ``+seed=N`` (the command line's, else the one in ``test.conf``; 1 without one):
every register and memory bit starts from a state drawn from the seed (a register with a reset until
the reset reaches it), so different seeds start from different states and a run is reproduced by its
seed. ``+seed=N`` also seeds the generators; each test directory fixes its seed, and a seed on the
command line replaces it (N from 1 to 2,147,483,647: Verilator reads 0 as a seed from the clock).
The testbenches read the first ``+seed`` they are given, so ``dv/bin/run_test`` passes one: a
plusarg on its command line drops the plusarg of the same name from ``test.conf`` (``+seed``, and
``+jobs`` of ``make regress``).

Seeds and reproducing a failure. A run prints its seed on its first line (``running TEST with seed
N``), so the seed of a failing
run is in its ``run.log``. ``dv/bin/run_test DIR +seed=N`` repeats that run exactly: the same job
stream from the generators and the same random initial state. ``make regress SEED=N`` runs the
10,000-job acceptance run on seed N instead of ``top_random``'s fixed seed, and a failing
acceptance run is repeated with the same ``SEED``. A failure found on a new seed is kept as a test:
a test directory with that seed in its ``test.conf``.
The top-level testbench asserts both resets with a falling edge 100 ps after time 0, before the
first clock edge, so that every asynchronous reset takes effect as it does in hardware held in reset
from power-on (a 2-state simulation that drives 0 onto a random initial 0 sees no edge). The RAM
wrappers check their ports outside their user's reset only (section "RAM wrappers and their
technology mapping" of the common cells). A test listed as a known failure sets ``KNOWN_FAIL`` (the
reason) and ``KNOWN_FAIL_MSG`` (a pattern of its failure) in its ``test.conf``: the runner reports
KNOWN-FAIL only for a run that ended with a failure line matching the pattern and no error line that
the pattern does not match; a build failure, a time-out, a crash or another failure is a FAIL.

Cover points
============

=========================  ========================================================  =========
Cover point                Bins                                                      Group
=========================  ========================================================  =========
key size x kind x tag      {128, 192, 256} x {encrypt, decrypt, GMAC} x {4, 8,       cg_crypto
                           12..16}
AAD, text block residue    ceil(len/16) mod q for AAD and text, crossed (q =         cg_lengths
                           SpecGhashLanes of jice_tb_cfg_pkg)
partial last block         AAD and text length mod 16: full, 1..15                   cg_lengths
empty AAD, empty text      crossed                                                   cg_lengths
IV length class            12 bytes, below 12, 13..16 (inline, hashed), over 16      cg_iv
                           (pointer), crossed with the key size
form and alignment         compact or gather, a buffer off a 16-byte boundary or     cg_layout
                           not; segments per list 1..8
status, detail             every status code (ST_JOB_ERR too), from the completion   cg_status
                           record the engine wrote; every malformed detail 1..11
                           (the AES-CMAC details 8..11 too)
error phase                descriptor, list, IV, AAD, text, expected tag, output     cg_status
                           write, tag write, completion write (the phase the test
                           injected)
bus error                  the same phases, the place of the failing beat in its     cg_bus_err
                           burst (only beat, first, middle, last) and the response
                           (SLVERR, DECERR), from the AXI4 memory agent's error
                           responses that the engine took
queue                      0..NumQueues-1                                            cg_status
inline frame               mode and offset class {integrity, conf, offset 0, 30,     cg_inl_frame
                           50, other} x direction x ceil(frame bytes / 16) mod q x
                           key size (the built sizes), crossed; frames with crypto
                           work
inline status              every flag of the egress status (ICV_FAIL, REPLAY_FAIL,   cg_inl_flags
                           NO_KEY, PN_EXHAUST, MALFORMED, POLICY_FAIL, CTX_ERR) and
                           no flag
inline events              frames of one context back to back (first beat in the     cg_inl_events
                           cycle after the last beat of the one before); an inline
                           J0 item taken by the core while a look-aside job is
                           between its first and last item
key-load under traffic     install of each built key size, zeroize one, zeroize      cg_keyload
                           all, each answered after it began with look-aside jobs
                           outstanding
install during H powers    the store in its H-power state (probe) with jobs of the   cg_hpow
                           installed context outstanding, with jobs of other
                           contexts outstanding, with another request waiting in
                           the port
=========================  ========================================================  =========

Corner cases of the requirements as design events. These cover points are sampled by
``jice_event_coverage`` from the probe ``jice_cov_probe_if``, which ``tb_jice_top`` connects by
hierarchical name to signals inside ``jice_top`` (read only), never from the stimulus or the
model; one sample per event:

=========================  ========================================================  ===============
Cover point                Design event sampled                                      Group
=========================  ========================================================  ===============
AAD and text residues,     per look-aside GCM job, at the crypto core's input        cg_core_lengths
both ending partial        (formatter item handshake, at the item with job_last):
                           the AAD and TEXT items counted modulo q, crossed where
                           the last AAD and the last TEXT item both hold fewer than
                           16 bytes (q x q cells); how each ends (none, a full
                           block, a partial block), crossed
GMAC-only and empty jobs   the same items: J0 and LEN only (empty), AAD but no       cg_core_kinds
                           TEXT (GMAC only), AAD and TEXT, TEXT only, an END item
                           alone (no crypto work), AES-CMAC items
inc32 counter wrap         a TEXT item with status ST_OK whose AES counter (the      cg_ctr_wrap
                           formatter's operand beside the item) has the low word
                           2^32 - 1, and one whose low word wrapped to 0
install during the         while the context store's H-power unit computes an        cg_hpow_busy
H-power computation        install's powers (from its start to its done): the
                           formatter reports jobs in flight that read the
                           installed context (the store's busy-tags query); the
                           formatter offers a read of that context; another
                           key-load request waits at the port
non-96-bit IV ahead of     the GHASH multiplier takes a lent IV-hash slot while      cg_iv_slots
data                       a look-aside data block is ready to issue (the slot
                           goes first), or while one waits at the GHASH input
read error on a job's      GHASH takes the first block of a look-aside hash while    cg_err_next
last read, next job's      the hash of the job before is still in flight (hashes
accumulator filling        leave in order), and that job's ST_RD_ERR first marked
                           its last TEXT item, its last AAD item (no text) or its
                           expected tag (the job's last read)
=========================  ========================================================  ===============

The read error of ``cg_err_next`` is located where the formatter marks it (the first item with
ST_RD_ERR), not by bus address; ``cg_bus_err`` gives the bus side of the same errors (the
memory agent records each error response the engine took, by bus word, and the group is
sampled when the job whose injected error lies in that word is checked). ``tb_jice_top`` reads
the item kinds and the GHASH stream index from the RTL packages (``jice_pkg``,
``jice_ghash_pkg``): they are encodings inside the design, as for the inline probe.

The counter wrap in random traffic: ``top_random`` (seed 13, 300 jobs) drew 40 IVs solved for
the wrap (``jice_test_base::rand_job``), and ``cg_ctr_wrap`` saw 26 TEXT items with the counter
low word 2^32 - 1 and 23 wrapped to 0. On a copy of the tree whose formatter increments the
counter over all 128 bits (``ctr_d = ctr_q + 128'd1`` in ``jice_fmt_item``, a carry into bit
32), ``top_random`` failed on the output bytes and tags of those jobs against the model (its
first error at cycle 8,059); the unchanged tree passes. That copy was run once in the build
folder and is not a row of the mutant table.

The crypto, length and IV groups are sampled only for jobs that ran the cipher (ST_OK or
ST_AUTH_FAIL). ``get_inst_coverage()`` of each group is printed at the end of every test; with
``--coverage-user`` the bins and crosses go to ``coverage.dat``.

``make coverage`` (``dv/bin/run_coverage``, described in "Coverage") builds one coverage model per
shipped configuration and one per configuration with the ASAP7 mappings, runs the top-level suite
of both shipped configurations on them (the tests that ``dv/bin/run_coverage --list`` names), and
fails (exit code 1, a ``GOAL MISSED`` line each) when line or branch coverage of ``rtl/`` is below
90 % (both configurations merged, or either alone) or a bin of the cover points above is not hit,
and (a ``SECTION MISSING`` line each) when a covergroup of the tables above has no bins in the data
of a configuration or a unit folder of ``rtl/`` has no line figure; the missed bins are listed (all
of them in ``build/cov/missed_bins.txt``). The cover points are judged per configuration: a bin
must be hit by a test of the configuration whose bins it is (the residues modulo q and the built
key sizes differ between them). Excluded, with the reason printed by the script:

* body-controller, every bin of AES-192 (``cg_crypto``, ``cg_iv``, ``cg_inl_frame``): the
  configuration builds AES-128 and AES-256 only;
* zonal-gateway, malformed detail 4 (``cg_status.cp_detail.d4``, context number): with 256
  contexts the 8-bit context field cannot name a context that does not exist;
* zonal-gateway, the AES-CMAC detail 4 (``cg_cmac_mal.cp_cmac_detail.d4``), for the same
  reason;
* both configurations, ST_JOB_ERR (``cg_status.cp_status.job_err``): the crypto core writes it
  only on an internal sequence error at its tag unit, which no stimulus at the ports can cause
  (``dv/unit/cmac_tag`` forces it).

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
inc32 counter wrap                 IVs solved for J0 ending in 0xfffffffc..f    top_directed,
                                   (directed); one in four random jobs with     top_random
                                   text and an IV of 16 to 64 bytes gets an
                                   IV solved for J0 = 2^32 - k, k in 1..b + 1
                                   (b text blocks); cg_ctr_wrap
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
Bus errors (ST_RD_ERR,             every phase (descriptor, list entry, IV,     top_errors(_bc)
ST_WR_ERR, ST_DESC_RD_ERR)         AAD, text, expected tag, output, tag,
                                   completion record) on its first, a middle
                                   and its last beat, each with SLVERR and
                                   DECERR; status by the model (precedence of
                                   the programming model, cookie zero after a
                                   descriptor error); ERR_INFO, ERR_IDX; the
                                   next job of the queue and a job of another
                                   queue correct; 120 random jobs on every
                                   queue with errors on a third of them;
                                   jobs of every block count after; at the
                                   end STATUS.IDLE, Q_STATUS, CONS = CPL =
                                   PROD, BUS_STALE 0 and the idle outputs of
                                   every unit (``jice_idle_bind``)
Read error on a job's last read    an SLVERR or DECERR on the last beat of the  top_err_next(_bc)
while the next job's hash fills    text (encryption), of the AAD (GMAC) and of
                                   the expected tag (decryption), text or AAD
                                   of 1 to q + 1 blocks, each followed at once
                                   by a good job on the queue: ST_RD_ERR and
                                   ST_OK by the model, ERR_INFO; fails unless
                                   cg_err_next saw each of the three; idle at
                                   the end as top_errors (at body-controller
                                   a known failure: only the text case was
                                   reached)
Completion after data              B of every data and tag write before the     every test
                                   completion record write
Key install and rotation           installs under traffic on contexts in use;   top_random,
                                   one key state per job                        top_directed
Strict install ordering, rotation  random installs (every built size, re-        top_keys_rotate(_bc)
under traffic                      installs changing the size), two installs
                                   in a row on one context, zeroize one and
                                   all, while jobs of every kind run on every
                                   queue and inline frames on other contexts
                                   (rotated between their frames); every job
                                   against the versions its window admits;
                                   fails without jobs between a request and
                                   its response, without ST_NO_KEY jobs,
                                   without jobs decided by each side of the
                                   rule (written before a request: old
                                   version; posted after an install's
                                   response: new key; after a zeroize's:
                                   ST_NO_KEY), or when
                                   an operation of cg_keyload was never
                                   answered with jobs outstanding
Install during the H-power         idle latencies (install LA + ceil(log2 q)    top_keys_hpow,
computation                        LM + q + 7, zeroize one 7, zeroize all
                                   N + 6 cycles, each checked); an
                                   install with a backlog of jobs of its own
                                   and another context, more posted while the
                                   probe shows the H-power state; an install
                                   offered during another's H powers (other
                                   and same context): taken only after the
                                   first response, responses in order, later
                                   jobs on the second key; cg_hpow (at          top_keys_hpow_bc
                                   body-controller the idle install latency
                                   has no specified figure: the test fails
                                   on it, a known failure)
Zeroize leaves no copy             scan of the holding registers (list below)   top_keys_zeroize(_bc)
                                   for the erased keys, their schedules and H
                                   powers (whole or 64-bit halves) after
                                   zeroize one (with traffic of another
                                   context) and zeroize all (idle); the scan
                                   sees: every scanner group finds live key
                                   material in the scans during traffic, and
                                   every round scans exactly the registered
                                   words
Usage policy (ST_POLICY,           a context per denial (decryption,            top_keys_policy(_bc)
POLICY_FAIL)                       encryption and GMAC, look-aside use, text
                                   on gmac_only, queues, inline use) and a
                                   random one; every job kind on every queue
                                   with the test's expected status; inline
                                   frames both ways; precedence against
                                   ST_MALFORMED, ST_NO_KEY and ST_RD_ERR; a
                                   policy lifted by an install under traffic
                                   (its own jobs end both ST_POLICY and ST_OK)
Context ECC (single-bit            backdoor flips of the store's RAMs (flops    top_keys_ecc(_bc),
corrected, double-bit detected)    and macro models): single-bit errors in      top_keys_ecc_macro(_bc)
                                   key and PN words (results exact,
                                   CTX_ECC_CORR by the counting rule),
                                   double-bit errors in key words (ST_CTX_ERR
                                   jobs, CTX_ERR frames, IRQ_STATUS.CTX_ECC,
                                   counter unchanged) and in a PN word
                                   (protect starts CTX_ERR, jobs exact; the
                                   install that replaces it reads it and sets
                                   CTX_ECC again), cleared by a new install;
                                   CTX_ECC_ERR (word, code word, context)
                                   after each case and at the first and the
                                   last context; address faults between the
                                   first and the last context's rows in both
                                   RAMs (unit test ctx, ctx_bc: uncorrectable)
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
Queue flush                        flush while the other queue runs: taken      top_directed,
                                   jobs complete, the others leave no trace,    top_flush(_bc)
                                   CONS = CPL = PROD, FLUSHED; the last queue
                                   flushed ten times (one round empty) while
                                   every other queue runs random traffic with
                                   errors, every job of theirs checked; the
                                   flushed queue runs again after each flush;
                                   idle at the end as top_errors
Multiple queues, WRR               all queues with weights 1..4 in random       top_random,
                                   traffic                                      top_perf
Backpressure, memory latency       random ready and gaps on every channel,      top_random,
                                   long stalls of 100..600 cycles on every      top_errors,
                                   channel, latency 1..60 cycles,               top_flush,
                                   out-of-order R and B                         top_reset
Reset under traffic                both resets with reads and writes in         top_reset
                                   flight; clean state and clean jobs after
Random initial state               +verilator+rand+reset+2, drawn from the      every test,
                                   +seed by +verilator+seed                     top_smoke_seeded_init
AXI4 protocol                      jice_axi_checker properties                  every test
Performance targets                PERF lines (below)                           top_perf,
                                                                                top_perf_bc
Inline protect and validate        every MACsec vector both ways, bit-exact     top_inline_vectors(_bc)
(scapy and AESGCM vectors)         against the file and the model; forged
                                   cases ICV_FAIL with the decrypted bytes
Inline modes, offsets, lengths     cg_inl_frame; lengths 1..1,600 and 9,216     top_inline_random(_bc)
                                   bytes, AAD_LEN 20, 28 and 20..64, offsets
                                   0, 30, 50 and random; every egress byte,
                                   tkeep, tlast and tuser
Inline frame cover point, every    one good frame per cell of cg_inl_frame      top_inline_cross(_bc)
cell                               (mode and offset class x direction x block
                                   count mod q x built key size), the length
                                   chosen for the cell; no flag, every egress
                                   byte against the model
Inline transmit PN                 PN insertion (PN field zeroed or random at   top_inline_vectors(_bc),
                                   the ingress), initial PN of the install,     top_inline_errors(_bc)
                                   PN_EXHAUST after 0xFFFF_FFFF, threshold
                                   event (IRQ_STATUS.INL_PN, INL_PN_CTX first
                                   event kept, W1C, irq_o)
Inline replay window               windows 0, 4, 2^32 - 1; same PN, below the   top_inline_replay(_bc)
                                   window, PN 0, forged and MALFORMED frames
                                   that must not move the state; back-to-back
                                   frames of one context
Inline start and end errors        every start error but CTX_ERR (below) and    top_inline_errors(_bc)
                                   every end error; the next frame unaffected
Inline under traffic               look-aside jobs, key installs and zeroizes,  top_inline_random(_bc)
                                   installs that land on a context's frames in
                                   flight (checked frame by frame), a reset
                                   with frames in the port, ingress gaps,
                                   egress backpressure and long stalls,
                                   continuity, cg_inl_events
Inline frames on a corrupt PN      a double-bit error in the PN word (code      top_inline_ecc(_bc)
word                               word 0, code word 2, data and check bit):    (frame ends: unit
                                   frame starts of both directions CTX_ERR      test ctx, ctx_bc)
                                   (no PN used, no update), IRQ_STATUS.CTX_ECC
                                   and CTX_ECC_ERR, a new install rewrites the
                                   word; frame ends of frames started before
                                   the error REPLAY_FAIL (unit test)
Inline frame counters              INL_PROTECTED, INL_VALIDATED, INL_ICV_FAIL,  every top_inline_* test
                                   INL_REPLAY_FAIL, INL_ERR against the
                                   scoreboard whenever the port has drained
                                   (drain points of top_inline_random, steps
                                   of the replay, errors and ECC tests) and at
                                   the end of each test
AXI4-Stream protocol               jice_axis_checker properties                 every test
=================================  ===========================================  ===============

Test directories
================

Besides the tests named above (``dv/bin/run_test DIR`` runs one; ``_bc`` and ``_mid`` run the
same test at body-controller and at the mid-range configuration):

=================================  =============================================================
Directory                          What it checks
=================================  =============================================================
dv/top/top_regs (_bc)              every register of the map (from the register source, not the
                                   RTL package): reset values, bits outside fields, access types
dv/top/top_secure (_bc)            secure-only registers: every register the map marks secure
                                   refuses non-secure reads and writes (PSLVERR, zero, value
                                   kept), the others answer; a secure queue's registers refuse
                                   them, through the APB-domain and the core-domain checks, at
                                   the first and last queue; AxPROT: every AR and AW of jobs of
                                   every kind on every queue carries its queue's Q_PROT
dv/top/top_driver (_bc)            the C driver of ``sw/`` (gcc, warnings as errors) through
                                   DPI-C: queue setup with coalescing, compact descriptors,
                                   doorbells, sleeping on ``irq_o``, completions of every job;
                                   every slot checked when the driver posts into it (it must
                                   not show the PHASE of the job's record); then on queue 0 a
                                   record write answered with SLVERR (index 1 of a ring of 4,
                                   through ``jice_take_lost``) and job 5 posted into its slot
                                   with descriptor reads held while job 4's interrupt is served
                                   (nothing taken for index 5); a flush of a ring of 16 right
                                   after sixteen jobs of 1,000 to 2,000 bytes (some dropped,
                                   checked as dropped), then forty jobs one at a time after
                                   ``jice_queue_enable``; a doorbell refused by the engine
                                   (PSLVERR), which ``jice_doorbell`` reports and rings again
dv/top/top_driver_slow (_bc)       the driver's run with every write response 250 cycles after
                                   its data, rings of 4 to 32, coalescing on (120 jobs at
                                   zonal-gateway, 50 at body-controller): no Q_PROD write
                                   refused, every job completes and is checked
dv/top/top_doorbell (_bc)          queue 0, ring of 4, B responses 150 cycles after the data,
                                   PROD = 4; in the cycle the record of index 0 shows its PHASE
                                   (its B outstanding) descriptor 4 goes into slot 0 and PROD = 5
                                   is written: accepted (no PSLVERR, Q_PROD 5), all five jobs
                                   complete and match the model
dv/top/top_flush (_bc)             the last queue flushed again and again under random traffic
                                   on the others (see "Queue flush" above)
dv/top/top_wrr (_bc)               each queue's share of the jobs under saturation against its
                                   weight (5 to 15, two orders), random memory latency
dv/top/top_lists (_bc)             gather and scatter list entries: reserved bytes ignored, the
                                   order of the list checks and their detail codes
dv/top/top_inline_errors,          inline start and end errors, replay window, random frames
replay, random, vectors (_bc)      and MACsec vectors (see the inline rows above)
dv/top/top_perf_bc                 the information figures and the inline first-beat and ICV
                                   figures at body-controller as INFO lines (section
                                   "Performance measurement")
dv/top/top_keys_rotate (_bc),      the key lifecycle tests (see the rows above); they list the
top_keys_hpow (_bc),               probes ``jice_ctx_bind.sv`` (the store's H-power state,
top_keys_policy (_bc),             read-only) and ``jice_ecc_bind.sv`` (the RAM backdoor of the
top_keys_ecc (_bc, _macro,         context store's specification, section "ECC");
_macro_bc), top_keys_zeroize       top_keys_zeroize (_bc) lists ``jice_key_scan_bind.sv``
(_bc)                              (below)
dv/top/top_err_next (_bc)          read errors on the last read of a job while the next job's
                                   hash fills (see "Read error on a job's last read" above)
dv/top/top_inline_cross (_bc)      one good frame of every cell of the inline frame cover point
                                   (see the inline rows above)
dv/top/top_inline_continuity       egress continuity: back-to-back 64-byte and 1,514-byte frames
(_bc)                              and random lengths up to InlFrameBytes (jumbo frames at the
                                   unrolled AES), protect and validate, random egress tready (40
                                   to 95 %) with long stalls that fill the egress buffer and stall
                                   the ingress inside frames; fails when fewer than 20 checked
                                   frames were stalled at the ingress; PERF lines of the longest
                                   tready low with the egress free (INFO)
dv/top/top_inline_sl (_bc)         SecTAG short length: secure data of 0, 1, 2, 15, 16, 17, 32,
                                   46, 47, 48 and 49 octets in every mode, both directions, AAD_LEN
                                   20 and 28, every built key size; validated frames padded after
                                   the ICV (1, 16, to the 60-byte minimum, 1..64 random octets);
                                   SL octets that do not fit (one off, 0 for a short frame, 48, a
                                   reserved bit, a frame cut in its ICV: MALFORMED; SL lowered by
                                   one: ICV_FAIL); fails without a padded frame
dv/top/top_inline_latency          first-beat latency of every protected frame in back-to-back
                                   streams (AES-256, 32-bit PNs, egress always ready, no
                                   look-aside job, INL_LA_SHARE 0): 30 frames of 21 to 40 bytes
                                   (AAD_LEN 20, INL_INTEGRITY or INL_CONF); trains of 16 equal
                                   frames per length 21 to 200 bytes and mode; a validated
                                   600-byte frame then ten protected ones of 60 to 600 bytes;
                                   random streams (length, mode, CONF_OFFSET, AAD_LEN 20 to 64),
                                   half with validated frames mixed in; tvalid checked high
                                   through each stream, every frame's bytes and status checked;
                                   fails when a protected frame's first egress beat follows its
                                   accepted first beat by more than 72 cycles; worst per stream
                                   as PERF lines (INFO)
dv/top/top_inline_latency_kl       first-beat latency of every protected frame while key-load
                                   operations run on other contexts: streams of 300 back-to-back
                                   64-byte frames of one context (AES-256, 32-bit PNs, AAD_LEN 28
                                   with the SCI, egress always ready, no look-aside job,
                                   INL_LA_SHARE 0), each operation taken and answered inside its
                                   stream, its phase (cycles from the latest first beat taken to
                                   the cycle the request was taken) recorded; (a) KL_READ_PN of
                                   context 7 (NEXT_PN 1000, window 16), of context 0 and of the
                                   highest context, one stream per phase 0 to 5, and one in a
                                   stream of INL_INTEGRITY frames at phase 3; (b) every 20 to 120
                                   cycles KL_READ_PN, KL_SET_TX_PN and KL_SET_RX_PN with rising
                                   values, KL_ZERO_ONE, of contexts 7 or 9, 0 and the highest;
                                   (c) KL_INSTALL (AES-256) of context 9 and of the highest
                                   context in INL_INTEGRITY streams; every frame's bytes and
                                   status and every key-load response (status; PN state against
                                   the inline model, zero for installs and zeroizes) checked;
                                   fails when a protected frame's first egress beat follows its
                                   accepted first beat by more than 72 cycles (73 in (c) for a
                                   frame whose J0 slot, 5 cycles after its first beat, comes
                                   from the install's acceptance to its response); per case a
                                   PERF line (INFO) with the worst latency
                                   and the frames at each latency above 70
dv/top/top_inline_kl_continuity    egress continuity of every frame while key-load operations of
                                   every kind run beside the stream (inline port specification,
                                   "Egress", Continuity): streams of 200 protected frames of 29
                                   to 90 bytes, then 800 validated frames (each a protected
                                   output offered once) with protected frames mixed in, tvalid
                                   high throughout (checked), egress always ready; AES-128 with
                                   XPN and AES-256 with 32-bit PNs twice each; 37-byte validated
                                   frames back to back; a stream with KL_ZERO_ALL among the
                                   operations. Beside each stream KL_SET_TX_PN, KL_SET_RX_PN,
                                   KL_READ_PN, KL_ZERO_ONE and KL_INSTALL of another context, each
                                   offered when the one before was answered. Fails on any cycle
                                   without a beat between a frame's first and last egress beat
                                   (named with the nearest key-load operation), and on any frame
                                   or key-load response the model does not predict; a PERF line
                                   per stream (INFO)
dv/top/top_inline_share            the look-aside minimum share (INL_LA_SHARE.N 0, 1, 4, 12, 0)
                                   under a saturating stream of 64-byte protected frames with
                                   AES-256 look-aside jobs waiting: look-aside and inline shares
                                   of the core's input cycles against their bounds, every frame
                                   and job checked, PERF lines (INFO)
dv/top/top_inline_share_bound      the look-aside minimum share bounds a job's wait: under a
(_bc)                              back-to-back stream of 64-byte protected frames (AES-256),
                                   four (and one) 64-byte AES-256 encryption jobs posted with one
                                   doorbell once five frames have started; with INL_LA_SHARE.N 1,
                                   4, 12 (1, 12 at body-controller) every record is written
                                   before the stream's last ingress beat and within a bound from
                                   the share (one turn in every N + F AES input cycles for each
                                   AES item, GHASH block and the tag of the job and of the jobs
                                   ahead of it: the test's header; the stream, 400 frames or 60
                                   at body-controller, grows to outlast that bound); N = 0
                                   (strict priority): no bound, the jobs complete correctly;
                                   every frame and job checked, PERF lines (INFO)
dv/top/top_inline_upstream (_bc)   RX_ERR on the last beat's tuser and tkeep violations (a hole,
                                   a half beat, a zero beat, a hole in the last beat) in every
                                   mode and direction among good frames: flagged, no ICV, no
                                   replay update (the next frame at the same PN passes)
dv/top/top_smoke_macro (_bc),      top_smoke and top_random with the ASAP7 mappings: RAM
top_random_macro (_bc)             wrappers over 4,096 bits on the macro models, clock gates on
                                   the ICG cell model (``dv/tech/asap7``)
dv/unit/ctx (_bc, _macro,          ``jice_ctx`` key-load operations with stand-ins of the
_bc_macro, _mid_macro)             formatter, the inline port and the lent slots, from their
                                   interface contracts, with the design's assertions; ECC
                                   errors injected through the RAM model; every frame end
                                   taken at most 4 cycles after its first offer (cycles in which
                                   the stand-in leaves an answer waiting not counted) and
                                   answered 2 cycles after the take, with a phase of frame starts
                                   back to back, frame ends at every phase after a start and
                                   key-load operations of every kind back to back beside them
                                   (histogram of the waits); ``_macro`` builds on the ASAP7
                                   macro and ICG models
dv/unit/core (_bc)                 ``jice_gcm_core`` with the look-aside and inline item streams
                                   as their senders give them, against the reference model
dv/unit/core_share                 dv/unit/core with the look-aside minimum share set
                                   (``+la_share=3``): inline J0 slots wait one cycle for waiting
                                   look-aside items (at least one must), no other inline slot
                                   waits
dv/unit/inline (_bc, _mid,         ``jice_inl`` with stand-ins of the context store and the
_macro)                            crypto core; every egress frame against a model of the frame
                                   transform; phases of key installs and zeroizes with frames of
                                   that context in the port, policy and context-error frames
                                   among good traffic, key purges while the core stalls, and the
                                   SecTAG short length (SL 1..47 and 0, padding after the ICV, SL
                                   octets that do not fit); the status word's context and direction
                                   on every frame; continuity of every frame in every phase,
                                   under the core stand-in's stalls and with the store stand-in
                                   holding frame ends up to its bound (phase "store bound": every
                                   frame end at the full 4 cycles); ``_macro`` on the ASAP7 macro
                                   and ICG models (a listed known failure)
dv/unit/aes (_bc, _mid, _asap7),   the AES and GHASH units at each configuration, with key
ghash (_bc, _mid, _asap7)          purges in traffic and idle (every idle bank zero after each
                                   edge); ``_asap7`` on the platform's ICG cell model, counting
                                   the ICG instances; ``ghash_badparam``: elaboration stops on
                                   L > q with the message naming both fields
dv/unit/ram, ram_asap7             ``jice_ram_1p`` and ``jice_ram_2p`` as flops and as ASAP7
                                   macro grids (every macro kind, several rows and columns)
dv/unit/clk_gate, clk_gate_asap7   ``jice_clk_gate`` as its latch model and as the platform's ICG
                                   cell, enables changing away from the clock edges
dv/unit/rdma (_bc, _macro),        the read and write DMA unit testbenches (``rdma.rst``,
wdma (_bc, _macro), cpl_page       ``wdma.rst``); ``_macro`` with the RAMs on the platform's
                                   models; the write DMA phases ``tag_last`` (a job's last data
                                   write alone fails, B latency 150 to 300 cycles: no tag write
                                   of that job on the bus, ST_WR_ERR) and ``small`` (400 jobs of
                                   64 bytes, fails above 10 cycles per job at zonal-gateway)
                                   and ``mac`` (AES-CMAC MAC writes of 1 to 16 bytes at every
                                   offset and across pages, verify jobs without a write)
dv/unit/fmt (_bc)                  ``jice_fmt`` with stand-ins of the scheduler, context store,
                                   read DMA and crypto core: AES-CMAC and GCM items against the
                                   specification, every MAC length, empty and partial messages,
                                   every policy mode, read errors, key purges; the CMAC items
                                   chained through the reference AES against the MACs of NIST
                                   SP 800-38B, Appendix D (AES-128, AES-256); back-to-back
                                   16- and 64-byte CMAC jobs in cycles per job against a bound
dv/unit/sched_decode (_bc)         ``jice_sched_decode``: random GCM and CMAC descriptors with
                                   faults of every check, status and detail against the
                                   programming model's order, every field and the walk request
dv/unit/model_inline               self-test of the reference model's inline frame transform:
                                   the specification's cases (the SL table among them), then
                                   every MACsec vector (padded cases: protect without the
                                   padding, validate drops it)
dv/formal/*                        the proofs of ``formal.rst`` (``make formal``)
dv/gate/tb_jice_gate_reset         the body-controller netlist of ``make synth UNIT=top
                                   CONFIG=bc`` from X in Icarus (``make gatesim``, outside
                                   ``make check``): every valid and ready, the APB response and
                                   the interrupt known from the second reset cycle to 200 cycles
                                   after the release, each payload known while its valid is 1
                                   (``synthesis.rst``, "Gate-level simulation")
=================================  =============================================================

None of these was run for this document; the list was read from the test directories and the
headers of their tests. ``make gatesim`` runs outside ``make check``; its runs are in the
synthesis document, "Gate-level simulation".

Registers scanned after a zeroize
=================================

``top_keys_zeroize`` and ``top_keys_zeroize_bc`` bind the scanners of
``dv/top/tests/jice_key_scan_bind.sv`` (read-only hierarchical references) into every instance
of the following, in seven groups:

* common cells: ``jice_fifo`` (every entry, both ``ClockGate`` variants), ``jice_spill_reg`` (both
  data registers, both variants), ``jice_ram_1p`` and ``jice_ram_2p`` (every
  word of the flop storage and the read-data hold, generated with the flop mapping only; the key
  RAM and the PN RAM among them);
* context store: ``jice_ctx`` ``key_q`` and ``hp_pow`` (the install working key and the H
  powers of ``jice_ctx_hpow``), ``jice_ctx_ram`` ``rsp_q`` (formatter response), ``jice_ctx_pn``
  ``start_ctx_q`` (inline start response record);
* formatter: ``jice_fmt_prep`` ``g_entry[i].key_q``, ``jice_fmt_item`` ``key_q`` and
  ``hpow_q``, ``jice_fmt_iv_hash`` ``iv_hash_h_q``;
* AES key windows: ``jice_aes_round`` ``s1_key_win_q`` .. ``s4_key_win_q``, ``s1_key_sbox_q``,
  ``s2_key_sbox_q`` (every round unit, unrolled and iterative); the lent slots of
  ``jice_gcm_lend`` are a clock-gated ``jice_spill_reg`` (common cells);
* GHASH powers: ``jice_ghash_lookahead`` ``hpow_q`` (GHASH power registers), ``jice_ghash``
  ``res_q`` (lent product result);
* GHASH multiplier: every registered operand stage of ``jice_gf128_mul`` (``g_exp[k].a_q`` and
  ``b_q``, each stage's pairs reassembled into its two 128-bit operands) and ``p_q`` (product);
* inline port: ``jice_inl_asm`` ``key_q`` and ``hpow_q`` (its item register is a
  clock-gated ``jice_spill_reg``, above).

A register or word fails when any 128 consecutive bits equal a pattern, or any 64 consecutive
bits equal a half of one: a 128-bit run of four consecutive words of an erased key's schedule
(FIPS 197 key expansion, so the key itself and every round key), the low half of an AES-256 key,
or one of its H powers H^1..H^q, each in block order, byte-reversed, bit-reversed and
bit-reversed within each byte. The patterns come from the reference model. Every scanner
registers its group and word count at time 0; a round fails unless it scans exactly the
registered words and bits, and the test fails when a group has no scanner. During the traffic
before the zeroize the registers are scanned now and then with the keys installed at that time;
the test fails unless every group found key material in some of those scans, and unless the scan
of the idle engine with a live context's patterns finds it. A macro-mapped RAM (ASAP7 mapping)
has no flops and is not scanned.

Performance measurement
=======================

``top_perf`` runs against a memory with a fixed 50-cycle read latency and no backpressure and
prints one line per target, ``PERF <name> <measured> <target> MET|MISSED``:

* AES-256-GCM, 4 KiB text and 32 bytes of AAD per job, 16 jobs across the queues: output W beats
  divided by the cycles from the first to the last output beat (target at least 0.92).
* 64 bytes of text and 16 of AAD per job, a different context and key on every job, eight queues
  of 40 jobs: cycles between completion record writes from the first quarter of the jobs to the
  last tenth (target at most 10).
* Inline latency (72 cycles from the first ingress beat to the first egress beat of a protected
  frame, AES-256): 24 protected frames (every mode, 64 to 1,514 bytes, AAD_LEN 20 and 28), each
  alone in the port with the egress always ready, the worst frame; once with the port idle and
  once while 4 KiB AES-256 look-aside jobs saturate the crypto core (the probe prints the
  look-aside share of the core's input cycles meanwhile).
* ICV within 16 cycles: from the egress beat of a protected frame's last payload byte to the
  egress beat of its last ICV byte, the same frames, idle and loaded. INFO lines: the ICV after
  the last ingress beat, the first-beat latency of validated frames, and the look-aside tag write
  AW after the job's last output W beat.

Information lines, ``PERF <name> <measured> - INFO (...)``, at both configurations (the
requirements give these figures no target), the memory at a 50-cycle latency unless noted:

* ``empty_job_cycles_per_job``, ``gmac_64b_aad_cycles_per_job``: jobs without AAD and text
  (12-byte IV), and GMAC-only jobs of 64 bytes of AAD, AES-256, one context, 40 jobs on every
  queue back to back: cycles between completion record writes in steady state (as the
  key-change target).
* ``iv12_64b_cycles_per_job``, ``iv13_64b_cycles_per_job``, ``iv64_64b_cycles_per_job``: the
  same for 64 bytes of text and 16 of AAD with a 12-, 13- (GHASH(IV) of an IV inside the
  descriptor) and 64-byte IV (GHASH(IV) of an IV read through its pointer).
* ``rdma_read_beats_per_cycle_lat100``, ``..._lat200``: 16 AES-256 jobs of 4 KiB text and 32
  bytes of AAD at a fixed 100- and 200-cycle read latency: R beats divided by the cycles from
  the first to the last R beat; ``rdma_peak_outstanding_reads_lat100``, ``..._lat200``: the most
  read bursts outstanding at the memory (AR taken, last R beat not yet sent) and the longest
  burst. More bursts outstanding than the configuration's MaxReadBursts, or a burst over 16
  beats, fails the test.
* ``key_install_aes128_cycles`` (and ``aes192``, ``aes256`` where built),
  ``key_zeroize_one_cycles``, ``key_zeroize_all_cycles``: cycles from the key-load request
  transfer to the KLR_OK response transfer, the response side always ready, no job or frame in
  flight.
* ``wrr_share_q<n>`` and the gather-job rates (``jice_sched_probe``), and at zonal-gateway the
  INFO lines of the inline and tag bullets above.

A MISSED target always fails the test (a miss listed in the known issues is a KNOWN_FAIL of the
test's folder, never a pass). The test also fails when a measurement could not be taken: a job
not completed (the driver's time-out), fewer than 16 completions, no read beat, a key-load
request without a KLR_OK response, no protected frame measured (idle or under load), or a
look-aside load that has not sent 8 write bursts within 100,000 cycles; no figure is then printed
as a value. Under load the look-aside share of the core's input cycles while the frames ran must
be at least 0.5 at zonal-gateway (about 0.68 measured), so the frames met a busy core; at
body-controller only 0.01 (0.024 measured: the iterative AES serves the inline stream first).
``top_perf_bc`` prints the information lines and the two inline figures at body-controller, all
as INFO lines (the targets are zonal-gateway's; the look-aside targets are not run there).
``make perf`` runs both.

Continuous integration
======================

``bash .ci/run`` runs ``make check``: ``lint``, ``elab``, ``formal``, ``test-rest``,
``coverage`` and ``mutants``, one after the other. Each of the 145 test directories runs once
in it, by the pass rule of ``dv/bin/run_test``:

* the 88 top-level tests of the two shipped configurations on the four coverage models of
  ``make coverage`` (coverage document, "What is run"), which give their verdicts and their
  coverage; so ``make check`` builds no plain ``tb_jice_top`` of zonal-gateway or
  body-controller. Coverage counting changes no cycle: on the coverage model ``top_perf``
  printed the ``make perf`` figures of the README (0.963 beats per cycle, 9.506, 9.907 and
  11.180 cycles per job, 72 cycles);
* ``test-rest`` (``dv/bin/run_tests`` with ``TEST_EXCLUDE``): the other 57, the unit
  testbenches, the Verilator runs of the formal properties and the mid-range tests, on plain
  models at -O0 (``CI_CXX_OPT`` of the Makefile) but those of ``CI_O1_TESTS`` at -O1: the
  crypto core's at body-controller, ``inline_bc``, ``inline_mid`` and the DMA units', whose
  runs at -O1 take more than about a sixth of their build. A build at -O0 costs about half
  the CPU time of one at -O1 and its runs five to ten times as much (``cmac_bc``,
  ``dv/bin/run_test``: build 93 s at -O0 and 178 s at -O1 on the shared eight-core machine;
  ``inline_bc``: build 72 s and run 226 s at -O0, 97 s and 22 s at -O1). Verilator's default
  level, -Os, is not used anywhere: it took 585 s of CPU time to build ``inline_bc``. The
  crypto core unit tests and
  ``formal_ghash_take_sva(_bc)`` share one model per configuration, as the GHASH take checker
  only reads the streams;
* ``mutants``: each mutant's test on its copy at -O0 but ``inline_bc`` at -O1
  (``CI_MUTANT_O1``; its run at -O0 would cost more than the build saves); the baselines of the
  unit tests at test-rest's levels, on the models that test-rest built; a top-level test's
  baseline is its PASS in the coverage part just before (``MUTANT_BASELINE_COV=build/cov``), so
  no plain top-level model is built for it (``make mutants`` alone runs it at -O0).
* the coverage models' hot code at -O1 (``COV_CXX_OPT`` of ``dv/bin/run_coverage``).

When ccache is installed (``.ci/run`` installs it), the Makefile sets Verilator's ``OBJCACHE``
to ``dv/bin/objcache``, which compiles Verilator's own runtime files (``verilated.cpp`` and its
siblings, the same for every model: 18 s of CPU time at -Os per model, 28 s with the
constraint solver's interface) through ccache, with the cache in ``build/ccache``, and a
model's own files directly. So each run compiles the runtime files once per set of flags
(plain and coverage models) instead of once per model. A model's own files are not cached:
within ``make check`` no model is built twice, and a mutant's copy changes the precompiled
header that every file of its model includes. ccache stores no failed compilation, and a hit
gives the object that the compiler gives (compared byte for byte on ``verilated.cpp``), so no
verdict depends on it; ``make OBJCACHE=`` builds without it.

``make test`` runs all 145 on plain models at -O1. Each result line of ``dv/bin/run_test``
gives the wall time and the CPU time (user plus system) of the model build and of the run;
``run_tests`` closes with their sums, ``run_coverage`` prints them per build and test.

Measured on this tree. "2 cores": a whole ``bash .ci/run`` on a clean clone with an empty HOME,
pinned with ``taskset -c 0,1`` to two cores kept free of other work, on the tree before the -O1
levels, the coverage-run baselines of the mutants and the last RTL change of the AES-CMAC
chaining unit; it was stopped in its coverage part (its -Os coverage build of the zonal-gateway
model had run 25 minutes). "6 cores": a whole ``bash .ci/run`` of this tree's RTL and top-level
tests on a clean clone with an empty HOME (the tree before the AES-CMAC chaining unit's
fixed-latency proof and its unit test's path checks), pinned with ``taskset -c 0-5`` (the other
two cores ran other tests for part of the time). CPU times are the sums of the result
lines.

=======================  ==================  ==================  ==============================
Part of ``make check``   2 cores             6 cores             CPU time (6 cores) and largest
                                                                 items
=======================  ==================  ==================  ==============================
``make lint``            137 s               106 s               the two tops side by side
``make elab``            159 s               256 s               the two tops side by side
``make formal``          217 s               112 s               29 proved, 24 cover runs
``make test-rest``       2,166 s (4,264 s    716 s               3,048 s: builds 2,209 s,
                         of CPU time)                            runs 839 s
``make coverage``        not reached         941 s               about 6,000 s: builds 4,091 s
                                                                 (zonal-gateway 818,
                                                                 body-controller 502, ASAP7
                                                                 458 and 2,313), 87 runs
                                                                 about 1,910 s (``top_perf``
                                                                 100)
``make mutants``         not reached         803 s               3,243 s: builds 2,430 s,
                                                                 runs 813 s; 34 killed, 2
                                                                 proved equivalent
=======================  ==================  ==================  ==============================

The coverage builds at -O1 cost more CPU time than at -Os at body-controller with the ASAP7
models (2,313 s in the six-core run above; the plain body-controller model 502 s) and less at
zonal-gateway (818 s against 1,695 s at -Os in an earlier two-core run); the level is not chosen
per configuration.

Vectors
=======

``top_vectors`` runs every case of ``dv/tests/cases/vectors.jsonl`` (or the file given with
``+vectors=PATH``): encryption checked against the file (pass cases) and the model, decryption
with the file's tag (ST_OK and the plaintext for "pass", ST_AUTH_FAIL for "fail"), and
ST_MALFORMED in both directions for an IV of 0 or more than 64 bytes. It prints one line per case
and ``N passed, N failed``. ``make vectors VECTORS=FILE`` calls ``dv/bin/vectors FILE``, which
rewrites the file into the flat form of the parser in ``build/vectors/`` and runs the test
through ``dv/bin/run_test``. No case is posted with a field the descriptor cannot encode: an IV
longer than IV_LEN holds (127 bytes) is posted as IV_LEN 127, which the engine must reject
(ST_MALFORMED, detail 2, checked as for any IV over 64 bytes); a case with AAD or text over
65,535 bytes or a tag length the descriptor does not take is reported as one that cannot be
posted and counts as failed. The generator stops on a case that does not fit the fields.

``top_inline_vectors`` (and ``_bc``) runs every case of ``dv/tests/cases/macsec.jsonl`` (or
``+macsec=PATH``) through the inline port: each case installs its key and SCI with its PN as the
initial PN on a context of a pool of eight; a "pass" case is protected (the egress must equal
the file's protected frame; the ingress PN field is zeroed on every other case), validated (the
egress must equal the plaintext frame, no flag) and validated again (a replay at window 0); a
"fail" case is validated (ICV_FAIL alone, the file's decrypted bytes). It prints
``N passed, N failed`` over the cases. ``make test`` checks the committed file against its
generator (``gen_macsec.py --check``).

Not covered yet
===============

* Double-bit errors in the PN word at a frame end (REPLAY_FAIL without an update) are not
  injected: ``top_keys_ecc`` corrupts the PN word with single-bit errors and, for protect starts
  only (CTX_ERR), with a double-bit error; the inline model does not predict a frame end on a
  corrupt PN word.
* Inline POLICY_FAIL and PN_EXHAUST on one frame: an exhausted context must have protected at
  PN 0xFFFF_FFFF, which its policy then allowed, and an install restarts the PN, so the pair
  cannot be reached through the ports.
* Inline installs and zeroizes land between the frames of their context (never while a frame
  of that context is in the port); frames of other contexts and look-aside jobs run meanwhile.
  ``top_keys_rotate`` follows the same rule: its inline contexts are rotated between their
  frames, so no frame crosses an install of its own context (the inline model would need the
  frame's context read time to predict such a frame).
* Interrupt coalescing is exercised by ``top_driver`` (the driver sets it per queue); no test
  compares the interrupt times against a coalescing model.
* Detail 4 (context number) and KLR_BAD_CTX cannot occur in the zonal-gateway configuration
  (8-bit context field, 256 contexts); top_directed_bc exercises them.
* The body-controller configuration runs top_smoke, top_directed, top_errors, top_flush,
  top_random and top_reset (directories ``*_bc``, same tests and checks); top_random_bc uses the
  16 contexts of that configuration and puts about 3 % of its jobs on contexts 16 to 255 on
  purpose (ST_MALFORMED, detail 4). top_vectors and top_perf run on the
  zonal-gateway configuration only: the vector file has AES-192 cases, which body-controller
  does not build, and the performance targets are those of the zonal gateway. The inline tests
  run at both shipped configurations (``top_inline_*`` and ``top_inline_*_bc``), and
  ``top_perf_bc`` measures the inline figures at body-controller as INFO lines. The mid-range
  configuration runs top_smoke and top_directed only (``top_smoke_mid``, ``top_directed_mid``).
* The RTL has no output that says the GHASH accumulator sets are free (a look-ahead holding an
  open hash still reads idle): after their errors top_errors and top_flush run jobs of every
  block count residue, whose tags would be wrong if an error job had left a set or lane dirty.
* test_en_i (scan) stays low in every test.
* The key-version window of a job is bounded by its posting and its first output, tag or
  completion record write (observable events), not by its context read: a job posted before a
  request but read after the write may use the new key, which the programming model allows, so
  it is admitted with both versions.
* ``make coverage`` runs every top-level test of both shipped configurations; the mid-range
  tests (``top_smoke_mid``, ``top_directed_mid``: not a shipped configuration) and the unit
  testbenches (``dv/unit``) are not part of it (coverage document, "What is run").
* A reset of one input alone resets both domains (integration guide); ``top_reset_domain`` and
  ``top_reset_domain_bc`` pulse each input alone under jobs and APB traffic. A reset of one
  domain's logic alone cannot happen in ``jice_top`` and is not tested.
* The 10,000-job acceptance run is not part of CI: ``top_random`` runs a few hundred jobs on a
  fixed seed (``+jobs=N`` runs more).

AES-CMAC
========

Written from the programming model (sections "AES-CMAC jobs", "Status codes" and "Key-load
port", POLICY bits 14:13) and NIST SP 800-38B; expected MACs come from the model's
``jice_ref_cmac`` and, for the vector test, from the cryptography package's CMAC.

* Model (``dv/model/jice_ref_cmac.svh``, the CMAC descriptor in ``jice_ref_engine``): subkeys,
  generate, verify, truncation, every key size, empty and partial messages; the CMAC field checks
  in the specification's order (details 1, 4, 6, 7, 8, 9, 10, 11), the message list, the modes of
  the policy (``mode_use_t`` with the specification's names ``deny_gcm`` and ``allow_cmac``), the
  direction bits (generate as encryption, verify as decryption; ``gmac_only`` does not restrict
  CMAC), read errors on the message and the expected MAC, the MAC write error, the verify
  mismatch. ``model_selftest`` checks it against the SP 800-38B examples, the CMAC vector file
  and directed descriptors of every status.
* Job generator (``jice_job``): a CMAC job has no IV, AAD or output; the words the
  specification says it ignores (2, 4, 6 and 7) get random values, so a read or a write through
  them shows as a bus error or an unexpected write; descriptor faults for each CMAC detail.
  Scoreboard: key versions carry the modes, so a job that meets an install which changes the
  modes matches one version's outcome wholly. Coverage (``jice_coverage``, groups ``cg_cmac``
  and ``cg_cmac_mal``): key size by direction, every MAC length, the message forms (empty, one
  complete block, one partial block, several ending complete or partial) by direction, both
  verify outcomes, every CMAC detail code.
* ``top_cmac_vectors`` / ``_bc``: every vector as generate and verify on a CMAC-only context,
  compact and gather, in batches of up to eight cases on eight contexts (installed while the
  engine is idle, then the batch's sixteen jobs posted on two queues and waited for at once, so
  that their messages chain side by side; a scoreboard error fails every case of its batch);
  directed: every CMAC detail alone and in order, the policy modes (CMAC on
  a GCM-only key and on a key with no mode, GCM on a CMAC-only key and on a key with no mode,
  both on a key with both), the direction bits, ``gmac_only`` with CMAC, the empty message with
  an unusable message pointer, CMAC and GCM jobs back to back on one queue. At zonal-gateway
  (``+cmac_max_message=9216``) the two 65,535-byte cases are skipped with SKIP lines and run
  at body-controller only, where they take a small part of the time (each chains 4,097 blocks,
  generated and verified).
* ``top_cmac_random`` / ``_bc``: random CMAC and GCM jobs on every queue but the last (every
  message form and MAC length, forged verifies, compact and gather, backpressure), bus errors at
  every phase a job has, installs with random modes under traffic, and flush rounds of CMAC and
  GCM batches on the last queue.
* ``top_perf_next`` / ``_bc`` (``make perf``): the CMAC targets (16-byte messages, 4-byte MAC, key
  change on every job across the queues, <= 10 cycles per job; 64-byte messages with AES-256,
  <= 16; one 4 KiB message alone, INFO; eight 4 KiB messages on eight queues, >= 8 blocks per
  AES-256 latency of 57 cycles).

Not covered yet: the chaining unit's own testbench and proofs (the chaining unit's), CMAC jobs
in ``top_random``'s 10,000-job acceptance run, a key install landing on the CMAC subkey
derivation of a job in flight (only random rotation reaches it), and reset in the middle of a
CMAC chain.

Extended packet numbering
=========================

Written from IEEE Std 802.1AE-2018 (GCM-AES-XPN) and the context store and inline port
specifications (cipher suite, SSCI and salt, 64-bit PN word, recovery from the lowest acceptable
PN, replay on 64 bits, PN operations); expected frames come from the inline model, which
``model_inline`` checks against scapy's MACsec layer.

* Model (``jice_ref_inline``): per context the suite, SSCI and salt; IV = (SSCI || PN) XOR salt;
  the 65-bit transmit next PN with exhaustion past 2^64 - 1 (2^32 - 1 for 32-bit contexts); the
  lowest acceptable PN (install max(1, P - window), moved to max(L, PN + 1 - window) by frames
  without a flag, raised by KL_SET_RX_PN); the recovery (L[63:32] + (p < L[31:0])) mod 2^32 || p
  with its wrap below L failing the replay check; KL_SET_TX_PN. ``model_inline`` checks the IV,
  the transmit PN across 2^32 and at 2^64 - 1, the recovery at and around the lowest and across
  2^32, the window, the set operations and every case of the XPN vector file.
* ``top_inline_xpn`` / ``_bc``: round trip in every mode and both key sizes across 2^32; PN
  recovery across 2^32 with frames at, just above and just below the window; a window of 8 with
  late and repeated frames; forged ICV, text and SecTAG PN; replays; the epoch that does not
  exist above 2^64 - 2^32; exhaustion at 2^64 - 1 beside a 32-bit context at 2^32 - 1; mixed XPN
  and 32-bit contexts with installs that switch the suite and a zeroize.
* ``top_inline_xpn_thresh`` / ``_bc``: INL_XPN_THRESH (HI then LO) at 2^32 + 2; the first
  context's protect frames across 2^32 raise the event once at the threshold PN, a 32-bit context
  beside it with a PN above the XPN threshold's low half none; an install of the last context
  above the threshold warns at once; KL_SET_TX_PN below the threshold raises nothing, above it
  warns at once and the next frame takes the set PN, a later lower set changes nothing; five
  contexts (the first, three between, the last) cross together while INL_PN is held: each is
  reported once through INL_PN_CTX, one W1C each, none lost, nothing after the last.
* ``top_perf_next`` / ``_bc``: XPN protect latency, AES-256, target <= 72 cycles; the ICV delay
  (<= 16) and back-to-back XPN protect streams of 64 and 1,514 bytes (6 cycles per frame and the
  egress beats + 1, first beat <= 72 and ICV <= 16 over every frame); INFO at body-controller.

Not covered yet: KL_READ_PN and the key-load response's PN fields at the top level (the unit
test checks them), XPN validate streams in ``make perf``, the KLR_BAD_PN
and KLR_BAD_WINDOW refusals, XPN frames in ``top_inline_random``, and frames of one XPN context
whose frame start reads a lowest acceptable PN that an earlier frame's end raises across an epoch.
