===========================================
Formal proofs of the common control cells
===========================================

SymbiYosys proves the contract of ``doc/common.rst`` for the small control cells of
``rtl/common/``: ``jice_fifo``, ``jice_spill_reg``, ``jice_rr_arb``, ``jice_wrr_arb`` and
``jice_hs_cdc``. Every property is written twice: once as a single-expression assertion for the
proof (``dv/formal/<cell>/jice_<cell>_fv.sv``), once as concurrent SVA with ``|->`` and ``|=>``
(``dv/formal/<cell>/jice_<cell>_sva.sv``) run in Verilator on random stimulus by
``dv/formal/<cell>/tb_jice_<cell>_sva.sv``.

Running
=======

``dv/formal/run_formal`` runs every ``dv/formal/*/*.sby`` inside its own folder (the ``[files]``
paths are relative to it) with the work directories in ``build/formal/``. It prints one line per
run, ``PROVED``, ``FAIL`` or ``UNDECIDED`` for a proof (an UNKNOWN or TIMEOUT status is
undecided and counts as a failure) and ``COVERED`` or ``FAIL`` for a cover run, then
``N proved, N failed``; it exits non-zero unless every proof is proved and every cover point
reached. ``FORMAL_TIMEOUT`` (seconds, default 1200) bounds each ``.sby``.

The Verilator runs are ordinary test folders (``dv/formal/<cell>/test.conf``) and run with
``make test``.

Method
======

* **Wrapper.** The formal wrapper instantiates the cell with every input free, adds the
  environment assumptions and a small reference, and asserts the contract against the reference
  through the ports only; no property reads a signal inside the cell. The cells' own
  ``JICE_ASSERT`` checks are compiled out (``read_slang -DJICE_NO_ASSERT``); they run in the
  Verilator tests.
* **Frontend limits.** Through ``read_slang`` a proof takes immediate assertions and clocked
  assertions of one expression: ``|=>`` is written with ``$past``; ``$stable`` and ``$onehot0``
  are not available and are written out (``x == $past(x)``, ``(v & (v - 1)) == 0``). Neither an
  ``initial`` assumption nor ``$initstate`` is read, so a register with an initializer marks the
  first cycle (``init_q``) and the reset is assumed low there.
* **Reset.** Reset is asserted in the first cycle and then free (any cycle, any length) for the
  single-clock cells; the properties are disabled while it is low.
* **Data.** The payload type is ``logic [7:0]``. The cells move the payload without looking at
  it, so eight bits stand for any width; the tracked-word check catches any mix-up of words.
* **No loss, duplication or reordering** (FIFO, spill register): a reference count follows pushes
  minus pops. A free input ``track_i`` picks any pushed word; the wrapper stores its data and the
  number of entries ahead of it, decremented on each pop. The word must stay inside
  (``TrackedInside_A``) and be at the output with its data once nothing is ahead
  (``TrackedHead_A``). As the solver may pick every word, this holds for all words.
* **Engine.** Every proof uses ``abc pdr`` (property-directed reachability), which finds an
  inductive invariant and gives an unbounded, complete proof; no result below is a bounded one.
  ``smtbmc yices`` in prove mode (k-induction, depth 20) was tried on the FIFO, spill register and
  both arbiters and returned UNKNOWN: through the ports only, the properties are not k-inductive
  without invariants on the cells' internal registers, which the wrappers do not read.
* **Non-vacuity.** A cover run per cell (``*_cover.sby``, ``smtbmc yices``, bounded to the given
  depth) must reach every cover point under the same assumptions: full levels, a tracked word
  behind Depth - 1 entries leaving, the longest allowed wait, a lock blocking another input, a full
  weighted turn, two words across the CDC and a word across it after a reset.
* **Fault check.** Each property set was also run once against copies of the cells with planted
  one-line faults (pointer not advancing, wrong count, ready from the other side, priority not
  moving, lock ignored, weight off by one, CDC handshake steps skipped, data taken from the wrong
  register). Every fault that changes behaviour failed the proof, and those also run in
  Verilator (three to four per cell) failed there; the faults that passed the proof were
  equivalent to the original (for example a write on a pop to the slot being popped). The copies
  lived in ``build/`` only.

Results
=======

Run on Yosys 0.69 with SymbiYosys 0.68 (``dv/formal/run_formal``, about 40 s in all):

=============================  ==============================  ========  ============  ======
Proof (``.sby``)               Configuration                   Engine    Result        Time
=============================  ==============================  ========  ============  ======
fifo_d1 .. fifo_d4             Depth 1, 2, 3, 4; T 8 bits      abc pdr   PROVED (4)    0-2 s
spill_reg                      T 8 bits                        abc pdr   PROVED        < 1 s
rr_arb_n2_lock0 .. n3_lock1    N 2, 3; Lock 0, 1; T 8 bits     abc pdr   PROVED (4)    0-1 s
wrr_arb_n3_w2                  N 3, WeightWidth 2              abc pdr   PROVED        1 s
wrr_arb_n3_w2_stable           as above, CheckStable 1         abc pdr   PROVED        1 s
hs_cdc                         T 8 bits, two free clocks       abc pdr   PROVED        2 s
=============================  ==============================  ========  ============  ======

Closing line: ``12 proved, 0 failed``. The eleven cover runs (FIFO Depth 1 to 4 at depth 16,
spill register 16, rr_arb four configurations 20, wrr_arb 24, hs_cdc 100 solver steps) reached
every cover point.

The Verilator runs (``make test``; 200,000 cycles each, seeds fixed in ``test.conf``, resets in
the middle of traffic) pass for all five cells, ``formal_wrr_arb_stable_sva`` (the SVA form of
``wrr_arb_n3_w2_stable``) included. The runs also passed seeds 11 to 13 at 300,000 cycles.

Properties and assumptions per cell
===================================

jice_fifo (Depth 1 to 4)
  Assumptions: reset first; the producer holds ``in_valid_i`` and ``in_data_i`` from a refused
  offer until the transfer (``InHold_M``). ``flush_i`` and ``out_ready_i`` are free. A transfer
  in a flush cycle is dropped (the cell's stated behaviour) and the reference empties.
  Assertions: ``CountRange_A`` (level within 0..Depth; left out at Depth 1 and 3, where the
  count width allows no other value), ``CountMatch_A`` (``count_o`` equals the
  reference), ``OutValid_A`` (``out_valid_o`` iff not empty), ``InReady_A`` (``in_ready_o`` iff
  not full, so it depends on the level only and Depth 1 takes a word the cycle after the old one
  leaves), ``TrackedInside_A``, ``TrackedHead_A``, ``OutStable_A`` (valid and data hold while
  valid and not taken, outside a flush).

jice_spill_reg
  Assumptions as for the FIFO (no flush). Assertions: level within 0..2; ``out_valid_o`` iff not
  empty and ``in_ready_o`` iff fewer than two words: both are functions of the reference count,
  a register, so neither follows the other side combinationally (the cell cuts valid and ready)
  and a word moves every cycle in steady flow; tracked word; output stability.

jice_rr_arb (N 2 and 3, Lock 0 and 1)
  Assumptions: reset first; each input holds valid, data and last from a refused offer until its
  transfer. ``out_ready_i`` is free. A grant ends with a transfer (Lock 0) or with a transfer with
  ``in_last_i`` (Lock 1). Assertions: ``ReadyOneHot_A``, ``ReadyOnTransfer_A`` (``in_ready_o`` is
  set only for the granted input on an output transfer), ``IdxRange_A``,
  ``GrantNeedsRequest_A``, ``OutData_A`` (the output carries the granted input's data),
  ``WorkConserving_A`` (outside a lock an offered input always makes the output valid),
  ``OutStable_A`` (valid, index and data hold while not taken), ``LockHolds_A`` (after a transfer
  without last only that input is granted until its last), ``RoundRobin_A`` (outside a stall and a
  lock, once a grant has ended, the grant is the first offered input at or after the input after
  the last ended grant), ``WaitBound_A`` (a waiting input sees at most N - 1 grants of other
  inputs end before its own transfer; with Lock 1 a grant is a whole packet).

jice_wrr_arb (N 3, WeightWidth 2)
  Assumptions: reset first only. Requests, weights (any change on any cycle) and
  ``gnt_accept_i`` are free. W(i) = max(weight(i), 1). Assertions: ``GntOneHot_A``,
  ``GntMatch_A`` (``gnt_o`` agrees with ``gnt_idx_o`` and ``gnt_valid_o``),
  ``GntNeedsRequest_A``, ``GntWhenRequest_A`` (a grant whenever any request), ``Hold_A`` (a
  grant that was valid and not accepted in the last cycle stays while its requester requests,
  whatever the other requests and the weights do), ``Keep_A`` (otherwise the holder of the last
  accepted grant keeps the grant while it requests and its turn is below W), ``Rotate_A``
  (otherwise the grant goes to the next requester in round-robin order after the holder, the
  holder itself last), ``WaitBound_A`` (a requester that keeps requesting sees at most
  (N - 1) x 3 = 6 accepted grants of others before its own; the cover run reaches 6, so the bound
  is tight). The reference decides the turn accounting of a grant in the cycle it is first given
  (it continues the holder's turn when ``Keep_A`` applies, else it starts a new turn) and keeps
  that decision while the grant is held. ``GntStable_A`` (CheckStable 1) states the stability on
  the outputs alone, without the reference. Cover points: ``WaitMax_C``, ``FullTurn_C`` and
  ``HeldTurnEnd_C`` (a held grant that starts a new turn of the holder, with all three
  requesting, is accepted). After reset the reference knows no holder, so the first grant is not
  checked against an order (the specification gives none).

jice_hs_cdc
  Proved with ``multiclock on``: both clocks are free inputs and the solver chooses every edge of
  each, so every frequency ratio and phase is covered, simultaneous edges included; the
  alternative of proving each side against free inputs of the other was not needed. Resets as
  ``jice_top`` makes them: one free reset asserts both domain resets together (asynchronously,
  at any time, as often as the solver likes, and in the first step) and each domain leaves reset
  on an edge of its own clock chosen by a free input, so the sides leave reset in any order.
  The source holds ``src_valid_i`` and ``src_data_i`` from a refused offer; ``dst_ready_i`` is
  free. Assertions (the cross-domain ones immediate, checked on every solver step):
  ``OneInFlight_A`` (source transfers minus destination transfers is 0 or 1: no word lost,
  overwritten or duplicated), ``SrcReadyEmpty_A`` (the source is ready only with nothing in
  flight), ``DstValidPending_A`` (the destination offers a word only while one is in flight),
  ``DstData_A`` (it is the last word the source took), ``DstStable_A`` (the destination output
  holds while not taken).

The Verilator runs
==================

Each test bench drives the cell (every configuration above as its own instance) with random
traffic under the valid/ready contract, in phases of light and heavy traffic and backpressure,
with rare flushes (FIFO) and resets in the middle of traffic, and checks it with the SVA checker
``jice_<cell>_sva`` and a queue scoreboard (FIFO, spill register, CDC). The checkers also assert
the stimulus side of the contract (``InHold_A``, ``SrcHold_A``, ``AcceptWithGrant_A``), so the
assumptions of the proofs are checked to hold for the stimulus. The CDC bench has two clock pairs
(destination slower and faster) and releases the resets through ``jice_rst_sync``. A test passes
only if it also reached its coverage goals (full levels, tracked words out, longest waits, a lock
blocking another input, a full weighted turn, a minimum number of transfers).

The properties sit in a checker module instead of the test bench itself because Verilator 5.052
shares the sampled state of ``$past`` and ``|=>`` between the iterations of a generate loop (a
property in loop iteration 1 saw the past value of iteration 0); checkers instantiated as modules
are not affected, and the per-input properties of the arbiter checkers are written over whole
vectors.

Grant stability of jice_wrr_arb
===============================

A grant computed from the requests in every cycle in which the holder does not keep it moves,
while valid and not accepted, to a requester that raises its request ahead of the granted one in
round-robin order; at ``jice_sched_fetch`` the pop payload would then change while valid
(``wrr_arb_n3_w2_stable`` fails on such a cell). The cell therefore registers a valid grant that
is not accepted together with its turn decision (continue the holder's turn or start a new
turn), gives that grant again while its requester requests, and applies the decision when the
grant is accepted. Deciding the turn on acceptance instead breaks the rules and the bound: a
grant given to continue the holder's turn and accepted after the holder's weight dropped would
start a new full turn, so the holder overtakes requesters that were waiting; a grant given to
the holder as a new turn (no other request at that time) and accepted after its weight rose
would continue the old turn. A copy of the cell with that variant fails ``Keep_A`` in 7 steps
and, with ``Hold_A``, ``Keep_A`` and ``Rotate_A`` removed, ``WaitBound_A`` in 13 steps. With the
decision taken at issue, a turn holds at most W <= 2^WeightWidth - 1 accepted grants and the
turn order is unchanged, so the bound of ``WaitBound_A`` stays (N - 1) x (2^WeightWidth - 1) and
is proved. A copy of the cell without the hold register fails ``Hold_A`` and ``GntStable_A`` in
the proof and in the Verilator run.

Not proved
==========

* Liveness: the proofs are safety properties. Fairness is proved as a bound in grants (ended
  grants of others for ``jice_rr_arb``, accepted grants for ``jice_wrr_arb``), not in cycles; a
  grant needs the consumer to take transfers, and under Lock an endless packet blocks the other
  inputs by design. That a word put into ``jice_hs_cdc`` eventually arrives is not proved (it
  needs both clocks to keep running); the cover run shows that words do cross.
* Only the configurations in the table; other Depth, N, Lock and WeightWidth values and payload
  types other than 8 bits (see Data above) are not proved.
* ``jice_hs_cdc``: no metastability model (the synchronizers are ideal two-flop delays, so their
  depth is not checked), and a reset of one clock domain alone during a crossing is not covered;
  the integration guide requires both resets asserted together.
* Inputs outside the contract (a producer withdrawing an offer, ``gnt_accept_i`` without a
  grant) are not covered; the cells' behaviour for them is unspecified.
* X propagation, the cells' own ``JICE_ASSERT`` checks (compiled out in the proofs; they run in the
  Verilator tests), synthesized netlists, and the other common cells (RAMs, clock gate,
  ``jice_sync``, ``jice_rst_sync``) are not proved.
