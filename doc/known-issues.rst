============
Known issues
============

What is not built yet, missed targets and failing tests, one line and a reason each. Figures
name the make target that measured them.

Features not built
==================

* Usage policy of look-aside jobs (ST_POLICY): built in the formatter, but no top-level test runs
  a job that a policy forbids (the reference model has no policy, the top-level key-load driver
  installs every key with a policy that allows everything).
* ECC of the context store (SECDED over key, H powers, SCI, PN and replay state, with a
  corrected-error counter): not built. CTX_ERR (uncorrectable context-word error) is therefore
  never raised.
* The top-level scoreboard accepts the old or the new key for every job pending at an install;
  it does not yet check that a job posted after the install response uses the new key, nor that
  jobs posted after a zeroize response end with ST_NO_KEY under random traffic.
* Key rotation under traffic is built (install interlock) and checked by the context store's
  unit tests (``dv/unit/ctx``, ``dv/unit/ctx_bc``) with stand-ins of the formatter and the
  inline port, but no top-level test installs keys while jobs of the same context run.

Targets
=======

* None missed at zonal-gateway (``make perf``): the inline first-beat latency meets its 72
  cycles with no cycle to spare, so any added register on the inline path misses it.

Verification and sign-off not run yet
=====================================

* ``make pnr`` (layout of body-controller) does not exist yet; ``make mutants`` runs six
  hand-chosen faults, not the 30 drawn at random that the
  requirements ask for, and no survivor analysis with eqy or mcy exists.
* ``make synth`` has timed the AES, GHASH and tag units and, at body-controller, the crypto
  core (``synthesis.rst``, "Results"); the whole top is not synthesized by ``make synth`` at any
  configuration on the current RTL (only a body-controller probe on earlier RTL, "Top level:
  probe, not a result"). At zonal-gateway ``make synth UNIT=core`` stopped at the flow's 4,096-bit
  memory limit on two flop FIFOs of the crypto core, the job-info FIFO ``u_info_fifo``
  (32 x 170 = 5,440 bits) and the H-power FIFO ``u_hpow_fifo`` (10 x 512 = 5,120 bits); the
  crypto core document lists both on ``jice_ram_fifo`` (RAM storage), and the run has not
  been repeated on that RTL. The formatter job FIFO (``jice_fifo``, JobFifoDepth = MaxJobs
  entries, flops) is still outside the RAM wrappers. The write DMA job table is behind
  ``jice_ram_2p`` where an array is over 4,096 bits (``wdma.rst``).
* ``make coverage`` was last run before ``top_inline_random`` passed: line 96.5 % and branch
  96.8 % (goals met), 339 of 375 cover-point bins, so it exited non-zero (goal missed: 35 inline
  frame-cross bins that the failing random test did not reach); not rerun since. ``make regress``
  and ``make mutants`` were not rerun on this RTL.
* ``make coverage`` merges both configurations and runs only the top-level tests; the AES
  package alone is at 72.9 % of its lines (its elaboration-time functions never run in
  simulation), and toggle, expression and FSM coverage are not measured.

Weaknesses found by review and by the unit checks
=================================================

* The scheduler walks the lists of up to four gather jobs at once, but issues jobs in order:
  gather jobs mixed with compact jobs overlap about two walks (``make perf``,
  ``gather_compact_64b_cycles_per_job`` 23.8 against 22.0 for gather jobs alone, INFO).
* The scheduler's round robin is ``jice_sched_wrr`` (per-round credits); the formal proofs of
  ``make formal`` cover the common-cell arbiter ``jice_wrr_arb``, which the scheduler no longer
  uses: the new arbiter has simulation tests (``top_wrr``, ``top_wrr_bc``) and no proof.
* Verilator 5.052 evaluates a ``$past`` or ``|=>`` assertion inside a for-generate loop, on
  signals declared in that loop, with another iteration's signals (reproduced in a small
  example); the register file's assertions were rewritten on module-level vectors, but other
  modules' assertions of that shape have not been reviewed and may check the wrong signals.
* Clock gating: only the crypto core's AES and GHASH have a clock gate; the valid-driven enables of
  the other register banks become feedback multiplexers in synthesis (about 99 % of the flops,
  ``doc/synthesis.rst``).
* The crypto core's FIFOs are not sized from the configuration's AES variant (the iterative AES
  holds at most four blocks, its delay and output FIFOs eight), and the H powers of each hash are
  copied into a FIFO rather than passed by reference.
* The context store answers one formatter read per 3 cycles: empty jobs (J0 and LEN only)
  back to back lose a cycle each.
* The install drain counts the inline frames of every context that started before the write:
  an install or zeroize also waits for frames of other contexts in flight (at most the longest
  frame, about 1,100 cycles).
* An inline frame in flight across an install or zeroize of its own context leaves with
  REPLAY_FAIL (its replay state was replaced), so a rekey drops the frames of that context in
  flight at that moment.
* A zeroize clears the copies of the context store and the formatter; the crypto core's AES
  pipeline and lent-slot registers keep the last key or H that passed them until overwritten.
* One IV hash is in flight at a time in the formatter: short jobs with IVs other than 96 bits
  run at about one per 14 to 21 cycles.
* A decryption writes its plaintext before the tag check finishes (the output of a job with
  ST_AUTH_FAIL must be discarded by software, see ``programming.rst``).
* GHASH builds a second data accumulator set that a single in-order pipeline does not need
  (about 128 x q flops).
* More than six lent GHASH slots in a row during a saturated item stream proceed only in the
  stream's gaps.
* At body-controller, items that need no cipher still take a slot of the iterative AES loop.
* The write DMA writes the tag even when a data write of the same job has already failed but its
  response is not yet back (the completion then says ST_WR_ERR).
* The top-level tests do not cover: scan (``test_en_i``), a reset of one clock domain alone, a
  key install during another install's H-power computation and zeroize under traffic (both in the
  context store's unit tests only), write responses out of order (every write uses AWID 0), and the
  look-aside vector test at body-controller.
* Inline port, not covered by the top-level tests: an install or zeroize of a context while
  frames of that context are in the port (the tests change a context's key between its frames;
  frames of other contexts and look-aside jobs run meanwhile), CTX_ERR (never raised), and
  POLICY_FAIL with PN_EXHAUST on one frame (not reachable through the ports). The inline tests
  compare the frame counters only at the end of each test.
* Inline port at body-controller: a frame leaves once it is whole (iterative AES), so the first
  egress beat of a 1,514-byte protected frame follows its first ingress beat by about 800 cycles
  (``make perf``, ``top_perf_bc``, INFO; no target at that configuration).
* Read DMA at body-controller: 0.915 words per cycle for a long stream at a 50-cycle latency,
  limited by its four outstanding bursts (unit benchmark of ``dv/unit/rdma_bc``).
