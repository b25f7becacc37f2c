============
Known issues
============

What is not built yet, missed targets and failing tests, one line and a reason each. Figures
name the make target that measured them.

Features not built
==================

* The usage policy (ST_POLICY, POLICY_FAIL) and the context store's ECC (ST_CTX_ERR,
  CTX_ERR, ``CTX_ECC_CORR``) are built and run at the top level (``top_keys_policy(_bc)``,
  ``top_keys_ecc(_bc, _macro, _macro_bc)``).
* GCM-AES-XPN (extended PNs, SSCI and salt), the key-load PN operations and the queued PN
  threshold events are built in the context store and checked by its unit test
  (``dv/unit/ctx``, ``ctx_bc`` and the ``_macro`` variants) only: the reference model has no XPN
  yet and no top-level test installs an XPN context, sends XPN frames (scapy's ``xpn_en``) or
  uses the PN operations; the inline port's latency and rate figures of ``make perf`` were not
  measured with XPN frames.
* PN read-back and set are on the key-load port only (the programming model's choice); no APB
  register returns a context's PN.

Targets
=======

* None missed at zonal-gateway in ``make perf``: the inline first-beat latency meets its 72
  cycles with no cycle to spare, so any added register on the inline path misses it.
* Inline first-beat latency, corner case outside ``make perf``: the frame right behind a key
  install's forced lent AES slot, with frames arriving back to back, starts one cycle later, so
  its first egress beat can follow its first ingress beat by 73 cycles (target 72; from the
  design of the forcing rule, not measured). It happens at most once per install.

Failing tests
=============

* ``top_inline_errors`` and ``top_inline_errors_bc`` (KNOWN_FAIL): the test and the reference
  model follow the earlier PN threshold rule (an event only at PN = INL_PN_THRESH, the first
  context kept and later ones lost); the specification now raises the event at PN >= threshold
  once per key, warns an install above the threshold at once and queues every context's event,
  so after the W1C of INL_PN the next pending context is reported where the test expects none.

Verification and sign-off not run yet
=====================================

* ``make pnr`` (layout of body-controller) does not exist yet.
* ``make mutants``: two of the 30 drawn faults are waived, not proved equivalent (no eqy or mcy
  proof was made): c10, the reset value of ``issued_q`` in ``jice_ctx_hpow`` (overwritten on the
  first clock edge after reset), and c15, the default of ``g_left_d`` in ``jice_wdma_agen`` (the
  register is clocked only through its clock gate, so the default is never captured in
  function; it would show with ``test_en_i`` high). The class rule of the draw is mechanical
  (a word list), so a few lines sit in a class a designer would not choose (the scheduler's list
  index counts as datapath), and some drawn lines feed only assertions.
* Synthesis (``make synth``) is timed at the slow corner before placement only: no fast corner,
  no placement, clock tree or routing. The worst register-to-register path of the whole engine at
  zonal-gateway (+296.6 ps) runs from the crypto core's delay FIFO through the GHASH issue
  decision and the H-power take into the read address of the look-aside H-power table's macro,
  and ends in a small gate driving twelve macro inputs; with placement and wires it is the path
  to watch (reading the table one cycle ahead would take it apart).
* ``make coverage`` merges the line and branch figures of both configurations (cover points are
  judged per configuration) and runs only the top-level tests; toggle, expression and FSM
  coverage are not measured.
* ``make formal`` proves the scheduler's round robin ``jice_sched_wrr`` with two and three
  queues only: the proof with four queues was undecided after 20 minutes (15 of 23 properties
  proved) and is not in the suite; eight queues are covered by simulation (``top_wrr``).

Weaknesses found by review and by the unit checks
=================================================

* The context store's 64-bit PN paths (XPN recovery and the IV's XOR after the PN word's
  decode, the 65-bit compares of the frame end and of the PN sets, the 64-bit transmit
  increment) have not been synthesized: ``make synth UNIT=ctx`` was not run after the change,
  so the 500 MHz margin of the PN pipeline is not measured.
* The context store takes the frame end's PN as the 64-bit PN of that frame's start response
  (the inline port's contract; the replay candidate is queued at the start); no RTL assertion
  checks that the two agree.
* The unit test runs the PN operations only while no frame of the operation's context is in
  flight (frames of other contexts run); a set racing a frame start or end of its own context is
  not tested.
* A validated frame start now reads the PN word too (for the suite and the XPN recovery), so it
  waits one cycle behind a W-stage write of an earlier start or end as protect starts did; a PN
  word with an uncorrectable error now gives CTX_ERR on validate as on protect. The inline
  validate latency figure (``make perf``) was not measured again.
* ``jice_ctx.sv`` holds about 690 lines without comments (declarations, instances and
  assertions included) after the PN operations were added: past the 600-line guide, a split
  (the sweep and drain control apart from the key-load sequencing) is not made.

* Random initial state: the unit testbenches drive their reset low from time 0 without an
  edge, so their registers keep their random initial state up to the first clock edge (their
  assertions, and the RAM wrappers', are off in reset); only ``tb_jice_top`` asserts its resets
  with an edge. Initial-state seeds were swept for ``top_smoke`` (220 seeds) and
  ``top_smoke_bc`` (10) only; every other test runs from the one state its fixed seed draws.
* ``jice_clk_gate``'s ``GatedEdgeEnabled_A`` is checked in reset (reset ``1'b1``); it has not
  fired under the seeded initial state, but it has the exposure that the RAM wrappers'
  assertions had.
* The scheduler walks the lists of up to four gather jobs at once, but issues jobs in order:
  gather jobs mixed with compact jobs overlap about two walks (``make perf``,
  ``gather_compact_64b_cycles_per_job`` 23.7 against 21.6 for gather jobs alone, INFO).
* Clock gating: the wide register banks of the AES, GHASH, crypto core, formatter, DMA engines,
  scheduler and inline port, the rows and read registers of the flop builds of ``jice_ram_1p`` and
  ``jice_ram_2p`` (rows of 8 bits or more), the macro grids' hold registers and the entries of
  ``jice_ram_fifo`` are clocked through ``jice_clk_gate``; the APB register file, narrow control,
  RAM rows under 8 bits (the read DMA's error flags) and the FIFOs built with ``ClockGate = 0``
  keep enables that synthesis builds as feedback multiplexers. Among the latter, some entries are
  wide and would gain from a gate: the write DMA's AW command FIFOs (55 bits an entry), the
  formatter's read-request FIFO and the top level's read-request spill register.
  ``make synth UNIT=top`` counts 10,285 flops with an enable and no ICG at zonal-gateway and
  5,448 at body-controller.
* Strict priority of the inline port (as the requirements ask): look-aside jobs wait as long as
  the inline stream saturates the crypto core, and so does an install whose drain waits for such
  a job. A key install's lent slots have a bound instead ("Context store", install under
  traffic): the lent AES request goes ahead of the next inline J0 item, the lent multiplies take
  the J0 cycles of later frames, so an install answers within the idle figure plus
  (F - 1) + (q - 1) q F cycles, F the items of the longest frame: 169 cycles with back-to-back
  64-byte frames (measured 88 to 98, ``top_inline_install``), about 13,400 with 16,383-byte
  frames. The frame behind a forced lent slot starts one cycle later (see "Targets").
* The crossing checker ``jice_hs_cdc_chk`` (``top_reset_domain``) was not seen to fire on the
  reset wiring before one reset served both domains: that run hit the error limit on other
  checks first, so its ability to catch a double or lost word is shown only by reasoning.
* ``test_en_i`` (scan) is not a functional mode: it opens every clock gate, so a gated register
  without its own enable loads on every cycle while it is high. It must be low in function.
* Empty jobs back to back run at 5.3 cycles per job and GMAC-only jobs of 64 bytes of AAD at 8.3
  (``make perf``, ``empty_job_cycles_per_job`` 5.295, ``gmac_64b_aad_cycles_per_job`` 8.266, INFO);
  the crypto core alone takes them at 2.5 (``dv/unit/core``). The context store now reads one
  context per cycle (``dv/unit/ctx``); a one-off probe count in ``top_perf`` found the formatter
  holding the store's response in 42,427 of 112,673 cycles, so the rate is set in the formatter
  or behind it (not analysed further).
* The formatter's IV-hash unit holds the context response while it hashes an IV: it takes one
  hashed job per 5 (short IV) to 8 cycles (64-byte IV), hidden today by the items of a 64-byte
  job; 64-byte jobs with a 64-byte IV run at 13.0 cycles per job, the read channel's 13 beats
  (``make perf``, INFO).
* An inline frame in flight across a zeroize of all contexts leaves with REPLAY_FAIL (its replay
  state was erased), as the context store specification states; an install or a zeroize of one
  context lets that context's frames in flight finish on the replaced state.
* A key-load operation can hold an inline frame end for more than the port's 4 cycles of frame-end
  response latency; that validated frame then pauses in the egress (no data lost). The
  frame-end allowance of 4 cycles makes the validate first-beat latency 78 cycles (``make perf``,
  INFO; no target), where it was 76 with 2 cycles, which let 3 of the 326 MACsec vectors pause
  inside a validated frame.
* The context store writes a corrected key word back in a free cycle of the key RAM port; no free
  cycle is guaranteed (formatter reads at one per cycle with frame starts could take every
  cycle), and until the write-back every read corrects the word again and counts in
  ``CTX_ECC_CORR``. The top-level test counts exactly only with the first read alone
  (``top_keys_ecc``).
* The context store's formatter read ready depends on the formatter's response ready (a
  combinational path into the key RAM's request and address); ``make synth UNIT=ctx`` gives
  +504.4 ps at zonal-gateway and the whole engine's worst path lies elsewhere.
* The tag unit's fail-safe (a decryption whose tag length is outside NIST SP 800-38D fails with
  ST_AUTH_FAIL) is not reached by any test: the scheduler rejects such descriptors and the
  ``TagLenLegal_A`` assertion fires first.
* A decryption writes its plaintext before the tag check finishes (the output of a job with
  ST_AUTH_FAIL must be discarded by software, see the programming model).
* GHASH builds a second data accumulator set that a single in-order pipeline does not need
  (about 128 x q flops).
* More than six lent GHASH slots in a row during a saturated item stream proceed only in the
  stream's gaps.
* At body-controller, items that need no cipher still take a slot of the iterative AES loop:
  empty jobs run at 28.3 cycles per job and GMAC-only jobs at 60.0 (``make perf``,
  ``top_perf_bc``, INFO).
* The write DMA holds a job's tag until the B responses of all its data writes are back; its
  result FIFO of 16 entries (about 2,464 flops at zonal-gateway) covers that wait, and with write
  responses far above about 150 cycles small jobs are limited by it and by the job table.
* The top-level tests do not cover: scan (``test_en_i``), write responses out of order (every write uses AWID 0), a write error response that arrives
  after its job's result (``dv/unit/wdma`` only), and the look-aside vector test at
  body-controller.
* Inline port, not covered by the top-level tests: POLICY_FAIL with PN_EXHAUST on one frame (not
  reachable through the ports), and ``top_inline_ecc`` with the ASAP7 memory models.
* Inline port at body-controller: a frame leaves once it is whole (iterative AES), so the first
  egress beat of a 1,514-byte protected frame follows its first ingress beat by about 800 cycles
  (``make perf``, ``top_perf_bc``, INFO; no target at that configuration).
* Read DMA at body-controller: 0.915 words per cycle for a long stream at a 50-cycle latency,
  limited by its four outstanding bursts (unit benchmark of ``dv/unit/rdma_bc``).
* For jobs that end with ST_NO_KEY, ST_POLICY, ST_CTX_ERR or ST_MALFORMED the scoreboard checks
  only the guard bytes around the output and tag buffers, not what the engine wrote inside them
  (the programming model does not define those bytes).
* Names: the inline egress (``bb``, ``tb``, ``ef``, ``o16_q``, ``s_q``, ``xtra_q``, ``x_go``)
  and the GHASH look-ahead (``hsel``) keep short local names, and the write DMA address
  generator and the PN pipeline of the context store name signals by stage prefixes (``g_``,
  ``p_``, ``b_``; ``c_``, ``w_``) explained only in their headers.
* The RAM wrappers' flop builds in Verilator: a zonal-gateway flop build has a gated clock per
  RAM row (for example 256 rows of the context store's key RAM, 256 of the reorder buffer), which
  adds a clock domain per row to the simulation model; build and run times of the flop-mapped
  tests were not compared with those of the RAMs with enables.
