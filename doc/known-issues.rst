============
Known issues
============

What is not built yet, missed targets and failing tests, one line and a reason each. Figures
name the make target that measured them.

Features not built
==================

* Inline port, IEEE Std 802.1AE-2018 SL (9.7) on protect: the port does not write SL; it checks
  the SL octet that the MAC side wrote against the frame's length and ends a frame whose SL does
  not fit with MALFORMED and no ICV (inline port specification, "Short length and padding").
  Writing SL needs the frame's length before the first AAD block (the SL octet is hashed in
  it, and GHASH of block 0 starts 5 cycles after the first beat): the length is known only at
  byte SecTAG + 47, in ingress beat 4 at AAD_LEN 20 to 32 and up to beat 6 at AAD_LEN 64 at
  zonal-gateway, so holding the first AAD block for it would cost every protected frame, long
  ones included, 2 to 4 cycles of the 72-cycle first-beat budget, which has none to spare
  (derived from the budget of "Latency and priority", not built or measured). The ways that
  keep the bound (a sideband length field from the MAC; a late GHASH correction of block 0,
  which needs H^n for n up to the frame's block count) are not built.
* The usage policy (ST_POLICY, POLICY_FAIL) and the context store's ECC (ST_CTX_ERR,
  CTX_ERR, ``CTX_ECC_CORR``) are built and run at the top level (``top_keys_policy(_bc)``,
  ``top_keys_ecc(_bc, _macro, _macro_bc)``).
* GCM-AES-XPN (extended PNs, SSCI and salt), the key-load PN operations and the queued PN
  threshold events are built in the context store, checked by its unit test (``dv/unit/ctx``,
  ``ctx_bc`` and the ``_macro`` variants) and at the top level by ``top_inline_xpn(_bc)`` (XPN
  frames across 2^32, recovery, replay, exhaustion), ``top_inline_errors`` (threshold events
  of 32-bit contexts) and ``top_inline_xpn_thresh(_bc)`` (INL_XPN_THRESH, KL_SET_TX_PN against
  it, an install above it, five contexts crossing together, first and last context). XPN
  validate streams are not measured by ``make perf`` (``top_perf_next`` has the XPN protect
  latency, ICV and protect stream lines only).
* The top-level environment applies no PN operation to its scoreboard or inline model: a test
  that issues KL_SET_TX_PN or KL_SET_RX_PN updates the inline model itself between frames of the
  context (``top_inline_xpn_thresh``, ``top_inline_latency_kl``); the key-load response's PN
  fields are checked at the top level only by ``top_inline_latency_kl``, on 32-bit-PN contexts
  without frames in the port (the unit test checks them in full).
* PN read-back and set are on the key-load port only (the programming model's choice); no APB
  register returns a context's PN.

* Test-mode purge (secure scan): not built. ``test_en_i`` opens every clock gate and purges
  nothing, so the keys in the AES stage registers, the formatter's key banks, the crypto core's
  H tables and the key RAM's read registers (in flop builds the key RAM rows too) can be shifted
  out by scan; the functional key purge cannot serve, as open gates let every gated bank load
  on each edge. The policy is specified in the integration guide ("Security"); it needs a
  synchronous clear in each unit and an input of the context store.
* Completion and tag writes keep AWID 0 with the data writes, so a slow completion-ring slave
  delays the B responses of every later job's data (``wdma.rst``, "ID use and ordering
  argument"); their own AWID, with the completion issued after its data's B responses, and the
  before/after figure with a slow completion slave are not built or measured.
* IRQ_STATUS and IRQ_ENABLE are not split by PPROT (one interrupt line): a non-secure driver can
  mask or clear the INL_PN and CTX_ECC causes that the secure world relies on.
* ``Cfg.SecureRegs`` = 0 is built only in the mid-range test configuration (``make lint``,
  ``make elab`` and ``top_smoke_mid``, ``top_directed_mid``), whose tests send only secure
  accesses: no test sends a non-secure access to a build without the PPROT check.

Targets
=======

* 64-byte jobs with 16 bytes of AAD, the key changing on every job across eight queues (target
  10 cycles per job; ``make perf``, ``top_perf``, 960 jobs, a steady window of 623 job periods,
  met only below the target by more than one period over the window): 9.506 with queue weights
  1 to 4 and encryptions and 9.907 with every queue at its reset WEIGHT (both met), 11.180 at the
  reset WEIGHT with every other job of a queue a decryption (missed). The 16 read bus IDs bound
  these jobs: each burst holds its ID for the 50-cycle read latency plus its beats and any wait
  for the R channel; in a trace of the key-change part run alone, 15.5 to 15.7 IDs were busy on
  average and the next burst waited for an ID in 70 % of the cycles. At the reset WEIGHT the
  scheduler reads descriptors two per burst (half a burst per job); a decryption adds its
  expected-tag burst and R beat (3 bursts and 9.5 R beats per job on average), which leaves the
  16 IDs no room at 10 cycles per job. Reads of four descriptors per burst (a quarter of a burst
  per job) are not built. ``top_perf`` is a listed known failure for the decryption line.
* AES-CMAC, eight 4 KiB messages on eight queues (``make perf``, ``top_perf_next``,
  ``cmac_4k_x8_blocks_per_aes_latency``): 6.957 blocks per AES-256 latency of 57 cycles (target
  8; before the chaining unit's block pool about 1, one message after the other). The formatter
  sends each message whole at the read rate, so the eighth message starts about 1,800 cycles
  after the first; the chaining unit alone reaches 7.125 with messages sent that way and 7.996
  with their blocks interleaved (``dv/unit/cmac``). Reaching 8 needs the blocks of several
  messages read interleaved (the formatter's read requests and item generator keeping several
  CMAC jobs open), which is not built. Even then the test's window (doorbells to the last
  completion record) holds the start-up (descriptor, first read, last MAC and record writes,
  about 250 cycles by estimate, not measured) beside 256 x 57 = 14,592 cycles of chain, which
  bounds the figure to about 7.9: the target is reachable only as a rate in steady state.
* The inline first-beat latency meets its 72 cycles with no cycle to spare (``make perf``: 72 for
  every protected frame alone, in back-to-back streams of 64- and 1,514-byte frames and under
  look-aside saturation), so any added register on the inline path misses it; the registered
  hand-offs tag output to result bypass to egress go, GHASH hash output to the tag units and
  context response to J0 are not built for that reason (each would cost one cycle: 73; "Inline
  stream port", "Registered hand-offs on the inline path"), and no cycle was found elsewhere.
* Inline first-beat latency next to a key install: the protected frame whose J0 slot meets the
  install's lent AES slot at the crypto core's input waits one cycle there, so its first egress
  beat follows its first ingress beat by 73 cycles (target 72), one frame per install
  (``top_inline_latency_kl``, case (c): 2 of 600 frames at 73 for two installs, the others at
  72). The install's lent AES request reaches the core's input within the five cycles from a
  first beat already taken to that frame's J0 slot, so the port cannot leave the free cycle
  before the first beat, as it does for lent GHASH slots. Key-load
  operations of other contexts (PN read and set, zeroize one, the install's write)
  and lent GHASH slots cost no protected frame a cycle after its first beat (cases (a) and (b):
  0 of 7,800 over 72).
* Inline first-beat admission after an ingress pause inside a frame (outside the MAC contract,
  ``s_axis_tvalid_i`` high from a frame's first beat to its last): the intake's horizons count
  each beat's blocks from the cycle the beat was taken and hold the egress horizon through the
  pause (which delays that frame's own release), so a protected frame offered behind it keeps
  the 72 cycles by their derivation; no test pauses inside a frame of a measured stream (not
  measured). The paused frame itself can leave later than 72 cycles after its first beat.
* Inline first-beat admission, count above the exact one: a frame with a start error (its beats
  pass without blocks), a protected frame with a MALFORMED end (no ICV beat) and a validated
  frame with padding after the ICV give fewer blocks and egress beats than the intake's horizons
  count for them, so a protected first beat behind such frames can be held a few cycles longer
  than needed (throughput only, not measured); the count of every other frame is exact. Without
  a protected frame in between, the surplus of a long run of such validated frames adds up in
  the window horizon (up to its saturation at 1,023, asserted never reached), and the next
  protected first beat waits for it once.
* Inline first-beat latency with the look-aside minimum share set (``INL_LA_SHARE.N`` > 0, reset
  value 0): a frame whose J0 slot gives its cycle to waiting look-aside work starts one cycle
  later, so its first egress beat follows its first ingress beat by 73 cycles (target 72), at most
  one frame in every N inline slots ("Crypto core", "Look-aside minimum share"); with N = 0 the
  bound is met as before. A saturating stream of 64-byte frames then runs at 7 cycles per frame.

Failing tests
=============

* ``top_err_next_bc`` (KNOWN_FAIL): at body-controller only the case of a read error on a job's
  last text beat while the next job's hash starts is reached; for a read error on the last AAD
  beat and on the expected tag the next job's hash was not seen to start before the job ended
  (the iterative AES and the job's remaining items leave no overlap in that test's stream; not
  analysed further). ``make coverage`` reports the two bins as known misses
  (``KNOWN_MISSED_BINS`` of ``dv/bin/run_coverage``: the run ends as a known failure, not a
  pass); the zonal-gateway test (``top_err_next``) reaches all three.
* ``top_perf_next`` (KNOWN_FAIL): the eight-message CMAC line above is a MISSED line of the test.

Verification and sign-off not run yet
=====================================

* CI time on 2 cores: no whole ``bash .ci/run`` of this tree was timed on two cores. On two
  cores (``taskset -c 0,1``), on the tree before the -O1 levels and the mutants' coverage-run
  baselines, lint, elab and formal took 513 s and ``make test-rest`` 2,166 s (4,264 s of CPU
  time); that run was stopped in its coverage part. The whole run of this tree on six cores
  (``taskset -c 2-7``, beside two synthesis runs) took 2,076 s and 8,681 s of CPU time (user and
  system, the whole run); at two CPU-seconds per second that is an estimate (not measured) of
  about 75 minutes on two cores, inside the limit of 120. On an earlier tree the largest items
  were: the four coverage builds (4,091 s, of which the
  body-controller ASAP7 model 2,313 s), the mutant copies (2,430 s) and the test-rest model
  builds (2,209 s).
* The crypto core's H-power table gives the zeroing of taken entries priority over writes during
  a key purge (``la_flush_q``, assertion ``FlushZeroes_A``), but no test fails without it: the
  unit test's traffic leaves cycles without a write right after each purge, where the lazy
  zeroing alone clears the entries.
* Install under inline traffic at the iterative AES: no bound is derived (the context store
  specification's formula counts one item per cycle at the AES input, true at the unrolled AES
  only); no make target measures installs under inline traffic at body-controller
  (``top_inline_install`` runs at zonal-gateway).

* ``make pnr`` (layout of body-controller, unit by unit: ``doc/synthesis.rst``, "Layout") has laid
  out only the units of the table there; the crypto core's glue (``core``) and the top-level glue
  (``top``) need the laid-out units as blocks with abstracts, which the flow setup does not produce,
  so ``syn/run_pnr`` stops on them and they are not laid out. The README quotes no placed figure for
  the units not in the table. Laid out: ``aes``, ``tag`` and ``ghash``; not yet: ``ctx``, ``regs``,
  ``sched``, ``rdma``, ``wdma``, ``fmt``, ``inl`` (about 3 hours each on this machine, one at a
  time). The three are laid out with the present SDC (minimum port delays), on RTL that this tree
  keeps unchanged in those units. The inline port, the crypto core's glue, the scheduler, the
  register file and the write DMA, which later changes touched, have no layout.
* Gate-level: the body-controller netlist runs only the reset test from X in Icarus (``make
  gatesim``, passed on this RTL); no top-level test has run on the netlist (``tb_jice_top`` reads
  internal signals of the RTL and passes the ``Cfg`` parameter, which a netlist does not have, and
  the platform's flop models are UDP tables that Verilator does not read). With every input idle
  no valid rises in the reset test, so its payload checks judge nothing there.
* The check of the paths between the two clocks (``syn/sta.tcl``) runs in ``make synth UNIT=top``
  at both configurations (0 paths outside the crossings' data words and the reset synchronizers
  at both); the layout flow (``make pnr``) reads the scoped SDC but does not run the check. The
  check lists one path per end point, so a second path from the other clock into a crossing's
  destination data flop, behind its data-word path, would not be seen.
* ``make mutants``: the two drawn faults that survive their tests, c10 and c15, are proved
  equivalent by SymbiYosys miters (``dv/formal/mutant_eq``) with ``test_en_i`` low, not by eqy
  (its register-by-register comparison takes neither the valid qualification of c10 nor the
  clock gate of c15); c15 would show with the scan enable high. The whole ``make mutants`` was
  not rerun with the proofs, only ``dv/mutants/run_mutants c10 c15``. The class rule of the draw
  is mechanical (a word list), so a few lines sit in a class a designer would not choose (the
  scheduler's list index counts as datapath), and some drawn lines feed only assertions.
* Synthesis (``make synth``) is timed before placement only (both corners; the fast corner's hold
  with ideal clocks); the unit figures of ``doc/synthesis.rst`` were measured before the SDC
  gained clock uncertainty, input drive and output load and were not rerun (the whole engine's
  were, at both configurations). The worst register-to-register path of the whole engine at
  zonal-gateway (+203.9 ps, ``make synth UNIT=top``) runs from the crypto core's delay FIFO
  through the GHASH issue
  decision and the H-power take into the read address of the look-aside H-power table's macro,
  and ends in a small gate driving twelve macro inputs; with placement and wires it is the path
  to watch (reading the table one cycle ahead would take it apart).
* ``make coverage`` merges the line and branch figures of both configurations (cover points are
  judged per configuration) and runs only the top-level tests; toggle, expression and FSM
  coverage are not measured.
* Cover points: the covergroups sample each checked job from the job the generator made and the
  reference model's result (the scoreboard has matched the design's completion record to it),
  not from probes of design events; the requirements' corner cases as design-event cover points
  (a key install during the H-power computation with jobs queued, a non-96-bit IV taking GHASH
  slots ahead of data, a read error on a job's last beat while the next job's accumulator
  fills, the error phase and beat from the AXI monitor) are not built.
* The random generators do not reach the inc32 counter wrap: a wrong carry into bit 32 is caught
  only by ``top_directed``'s wrap cases, not by ``top_random`` or ``top_vectors``.
* The proofs of the crypto core's pending-FIFO room bound and of the inline GHASH take
  (``dv/formal/pend_room``, ``dv/formal/ghash_take``) restate the core's connections and depth
  formulas in their wrapper rather than reading ``jice_gcm_core``, and take the GHASH clock as
  always running; the H-power timing they assume is asserted in the crypto core unit tests
  (``formal_ghash_take_sva``, ``formal_ghash_take_sva_bc``), not proved.
* ``make formal`` proves the scheduler's round robin ``jice_sched_wrr`` with two and three
  queues only: the proof with four queues was undecided after 20 minutes (15 of 23 properties
  proved) and is not in the suite; eight queues are covered by simulation (``top_wrr``).

Weaknesses found by review and by the unit checks
=================================================

* The context store's PN pipeline is not split after the SECDED decode: the frame start's
  decode, start decision and response stay in one cycle (its 2-cycle response is on the inline
  port's 72-cycle first-beat budget, which has no cycle to spare), and the frame end's 65-bit
  compares follow the PN word's decode in the same cycle. ``make synth UNIT=ctx`` gives +275.5 ps
  register to register at zonal-gateway (+379.4 ps before the address fold; worst path: key RAM
  read flag, hold multiplexer, fold, decoder, start decision, open-frame FIFO marks) and
  +445.0 ps at body-controller, below the 400 ps pre-placement margin the context store aims at
  for zonal-gateway; not placed. A split needs one more cycle of frame-start latency found
  elsewhere on the inline path.
* AES-CMAC results leave in job order with the GCM jobs (the tag unit's join), so a queue's job
  behind a long CMAC message waits for that message's chain (one block per AES latency: about
  14,600 cycles for 4 KiB), whatever queue it is on; the block pool lets the jobs behind it run
  meanwhile, but their completions wait. ``top_cmac_random`` bounds the wait of a queue at three
  times that chain and prints the longest (15,168 cycles at zonal-gateway, seed 33).
* The chaining unit's block pool keeps the last block of each message, M_n XOR K1 or the padded
  block XOR K2, after the message: with the message known, it gives the subkey and from it
  L = E(K, 0^128), the context's H. Pool entries are not cleared on a key purge (not readable
  through any port, but a copy of key-derived material that the purge of the other units
  removes).
* The block pool (``PoolBlocks`` = 256 x ``NumQueues`` entries: 2,048 x 129 bits with a
  2,048 x 11 link RAM and free FIFO at zonal-gateway, 512 entries at body-controller) is far
  larger than the rest of the chaining unit. In the ASAP7 build its three RAMs take the grid of
  fewest macros (``FewestMacros``), the 128 x 64 register file: 48 macros for the block RAM and
  16 each for the link RAM and the free FIFO at zonal-gateway (80, counted from the wrapper's
  rule), 12 + 4 + 4 at body-controller (``make synth UNIT=top CONFIG=bc``: 21 fakeregfile_128x64
  in the engine). Eighty macros for one unit is a floorplan problem of its own; a pool on
  single-port macros in two banks, or a smaller pool that gives up part of the eight-message
  figure, is the way out. ``core_macro`` passed with the pool on the macro models; no unit test
  of ``dv/unit/ram_asap7`` builds a grid with ``FewestMacros`` set.
* At body-controller the chaining unit picks a continuing slot one cycle after its block leaves
  the iterative AES (whose return is not known a cycle ahead): 4 Nr + 2 cycles per chained block
  where the AES's loop has a free place, one more than before the registered pool address
  (``top_perf_next_bc``, INFO lines: one 4 KiB message 0.971 blocks per AES latency, was 0.987;
  two messages 1.871, was 1.901). Knowing the return a
  cycle ahead would need an output of the AES unit, which is laid out and was not changed.
* The chaining unit's proofs (``make formal``) run at two slots and a pool of 4 blocks, and the
  one of the unrolled AES's pick (``cmac_chain_fixed``) at an AES latency of 3 cycles, not at
  the shipped sizes (24 slots, 2,048 blocks, latency 56 at zonal-gateway): at a pool of 8 the
  request and block-count proofs were not decided in 1,200 s. The shipped sizes rest on the unit
  and top-level CMAC tests, whose assertions include the properties of the proofs.
* The context store takes the frame end's PN as the 64-bit PN of that frame's start response
  (the inline port's contract; the replay candidate is queued at the start). The assertion
  ``EndPnOfStart_A`` of ``jice_ctx_pn`` forms the candidate again from the end's PN and the
  window: exact while PN + 1 > window; below that (both clamped to 0) a wrong PN passes it.
* The unit test runs the PN operations only while no frame of the operation's context is in
  flight (frames of other contexts run); a set racing a frame start or end of its own context is
  not tested (the rule, ordering at the operation's R slot, is specified in the context store's
  document, "Key-load operations"): the unit test's model applies a PN operation at its request
  and a frame start's PN at its response, so it cannot yet predict the order of the two.
* A validated frame start now reads the PN word too (for the suite and the XPN recovery), so it
  waits one cycle behind a W-stage write of an earlier start or end as protect starts did; a PN
  word with an uncorrectable error now gives CTX_ERR on validate as on protect. The inline
  validate latency figure (``make perf``) was not measured again.
* The sweep and drain control left ``jice_ctx.sv`` for ``jice_ctx_drain.sv`` (122 lines), but
  ``jice_ctx.sv`` still holds 682 lines without comments and blank lines (ports, declarations, six
  instances with their connections and assertions included; the logic itself is about 300), and
  ``jice_ctx_pn.sv`` 639: both past the 600-line guide by that count. A further split of
  ``jice_ctx_pn`` (start decision and replay check apart from the RAM port and forwarding) is not
  made.
* ``top_inline_ecc(_bc)`` no longer reaches a frame end on a corrupt PN word: since extended PNs
  a validated frame's start reads the PN word and gets CTX_ERR, so only frames that started
  before the error end on it; the context store's unit test covers that case, the top level
  does not.
* SECDED with the address folded in detects a read of another row when no bit of the row read is
  flipped; a read-address fault together with a flipped bit in the code word that shows the
  fault can be miscorrected (two faults, beyond SECDED). CTX_ECC_ERR keeps the first event only,
  and an event between software's read of it and the W1C of IRQ_STATUS.CTX_ECC sets CTX_ECC
  again with CTX_ECC_ERR not valid.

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
  ``jice_ram_2p`` (rows of 8 bits or more, arrays of at most 4,096 bits), the macro grids' hold registers and the entries of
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
  (F - 1) + (q - 1) q F + 2 cycles, F the items of the longest frame: 171 cycles with back-to-back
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
  response latency (and one cycle more, the validate hold's margin for a frame end that meets a
  frame start or a PN write); that validated frame then pauses in the egress (no data lost). The
  frame-end allowance of 4 cycles and the margin make the validate first-beat latency 79 cycles
  (INFO; no target), where it was 76 with 2 cycles and no margin, which let 3 of the 326 MACsec
  vectors pause inside a validated frame.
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
* Frame end on a PN word with an uncorrectable error (REPLAY_FAIL, no update): no top-level test
  reaches it any more. A frame start reads the PN word in both directions, so once the word is
  corrupt every frame of the context ends with CTX_ERR at its start; ``top_inline_ecc(_bc)``
  now expects CTX_ERR for its validated frames, and only a word corrupted between a frame's start
  and its end (not injected by any test) reaches the frame-end rule. The context store
  specification's ECC section still names the PN word for protect starts only, beside the
  pipeline section's rule for both directions.
* Inline SL and padding, not covered by any test: RX_ERR or a ``tkeep`` violation on the padding
  beats of a validated frame (the rule, an end error for the frame, is specified and built but
  only reasoned), padded frames under long egress backpressure, and padded frames in the
  ``top_inline_random`` and ``top_inline_continuity`` streams (the unit test's short-length
  phase and ``top_inline_sl(_bc)`` send them back to back with mild backpressure only).
* Inline padding costs time, not only buffer room: the padding beats of a validated frame are
  taken at one per cycle, hold egress-buffer credits until the head stage drops them, and come
  before the frame's last beat, so its ICV check and first egress beat wait for them (a frame
  with SL 1 padded to 1,500 bytes is as slow as a 1,500-byte frame). Padded to the 60-byte
  minimum, no cost was seen: ``inline_short_padded_validate_first_beat_latency`` 79 cycles, as
  unpadded validated frames (``make perf``, INFO; no target for validate).
* Inline port at body-controller (and every iterative-AES configuration): store and forward, a
  frame leaves once it is whole and its result is in, so the first egress beat of a 1,500-byte
  frame follows its first ingress beat by about 1,610 cycles in ``dv/unit/inline_bc`` (it was
  908 when a frame was released on a full 1 KiB buffer; ``make perf`` was not rerun for
  ``top_perf_bc``; no target at that configuration). A frame longer than ``InlFrameBytes`` is
  released when it fills the egress buffer and may pause inside (continuity is owed only up to
  ``InlFrameBytes``).
* Inline egress buffers at body-controller: 256 entries each (beats 256 x 71 bits, text blocks
  256 x 129 bits, both on macros with ``JICE_ASAP7_MACROS``) for the store and forward of
  2,000-byte frames, twice the earlier 128; area and timing of the change were not measured
  (``make synth`` was not run). The hold's counter and delay-line insertion were not timed
  either.
* Inline continuity rests on two premises outside the port, each asserted: the crypto core takes
  the items of a frame that has started to leave in the cycle they are offered
  (``StartedItemTaken_A`` in ``jice_inl``; the unit test's core stand-in obeys it through a probe),
  and the context store answers a validated frame's frame end within ``EndRspLatency`` (6)
  cycles of the request (``EndWaitBound_A``, ``EndRspInTime_A``). The bound is argued in
  ``ctx.rst`` ("Inline frame start and frame end") and asserted in every simulation; it is not
  proved formally.
* The validate hold counts the frame end from the port's request, and the port's request
  register holds one request: a validated frame's result that arrives while the previous
  frame's request still waits for the store stays in the crypto core until the register is free,
  and its answer then comes later than its result + 1 + ``EndRspLatency``. With key-load
  operations back to back beside a stream of the shortest validated frames the PN RAM port is
  fully used (a start's read per frame, a frame end's read and write, two cycles per key-load
  operation), so a frame end queued that way may not catch up. No bound from a result's arrival
  to its answer is derived or asserted. At the top level no frame paused
  (``top_inline_kl_continuity``: 37-byte validated frames back to back with key-load operations;
  ``top_inline_errors_steps``). ``dv/unit/inline`` with ``+end_wait_literal`` (the store stand-in
  holds every frame end the full 4 cycles the store's bound allows) pauses a validated 60-byte
  frame for one cycle (random phase, cycle 141,728): the case is reachable within the store's
  contract. By default the unit test's store stand-in takes a frame end before the next
  validated result arrives, an assumption of the stand-in that the store does not guarantee.
  Not mended: the port needs to queue a second request and the store to take frame ends in
  consecutive cycles (or the hold to allow the queued case).
* ``dv/unit/inline_macro`` (listed known failure; ``dv/unit/inline`` at seed 44 too), with the
  crypto-core stand-in's item stalls and the store stand-in at its bound (phase "store bound,
  core stalls"): a validated 1,516-byte frame paused one cycle
  before its last egress beat. The hold released the frame from its counter and the stand-in
  stalled one of the frame's items in the cycle the frame started to leave; ``phase_started_o``
  rises one cycle after the start, so ``StartedItemTaken_A`` does not cover that cycle and the
  hold counted no progress for the stall. Whether the crypto core can leave an item waiting in
  that cycle was not checked; not mended.
* The inline reference model (``jice_ref_inline``) gives a transmit next PN and a lowest
  acceptable PN of 1 for a context after a zeroize, where the programming model and the RTL give
  zero; ``top_inline_kl_continuity`` keeps that state itself to check the key-load responses.
  The model is not corrected.
* Read DMA at body-controller: 0.915 words per cycle for a long stream at a 50-cycle latency,
  limited by its four outstanding bursts (unit benchmark of ``dv/unit/rdma_bc``).
* ``top_cmac_vectors(_bc)`` runs its cases in batches of up to eight: a wrong MAC fails only its
  case, but a scoreboard or driver error while a batch runs fails every case of the batch (the
  scoreboard keeps no error count per job; its error lines name the job).
* For jobs that end with ST_NO_KEY, ST_POLICY, ST_CTX_ERR or ST_MALFORMED the scoreboard checks
  only the guard bytes around the output and tag buffers, not what the engine wrote inside them
  (the programming model does not define those bytes).
* Names: the GHASH look-ahead (``hsel``) keeps short local names, and the write DMA address
  generator and the PN pipeline of the context store name signals by stage prefixes (``g_``,
  ``p_``, ``b_``; ``c_``, ``w_``) explained only in their headers.
* The RAM wrappers' flop mapping of an array over 4,096 bits (which every ASAP7 build maps to
  macros, so the flop form is only their simulation model) loads its rows and read register
  through enables, not gated clocks: the simulations of those arrays no longer run
  ``jice_clk_gate``'s ``GatedEdgeEnabled_A`` nor the scan enable's opening of their rows (the
  clock gate's own unit tests and the arrays of at most 4,096 bits still do). Arrays of at most
  4,096 bits keep a gated clock per row of 8 bits or more, each a clock domain of the
  simulation model (838 clock triggers remain in the zonal-gateway ``tb_jice_top`` model).
