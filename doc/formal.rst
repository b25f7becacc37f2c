=====================================
Formal proofs
=====================================

SymbiYosys proves the contract of the common cells document for the small control cells of
``rtl/common/``: ``jice_fifo`` and ``jice_spill_reg``, each in both variants of its ``ClockGate``
parameter, ``jice_rr_arb``, ``jice_wrr_arb`` and ``jice_hs_cdc``; and the credit
rounds of the scheduler's weighted round robin ``jice_sched_wrr`` (``rtl/sched``; scheduler
document, section "Queue selection and inline priority"). The scheduler no longer uses
``jice_wrr_arb``; its proof stays, for the common cell. Every property is written twice: once as a
single-expression assertion for the proof (``dv/formal/<cell>/jice_<cell>_fv.sv``), once as
concurrent SVA with ``|->`` and ``|=>`` (``dv/formal/<cell>/jice_<cell>_sva.sv``) run in Verilator
on random stimulus by ``dv/formal/<cell>/tb_jice_<cell>_sva.sv``. Both variants of a cell share
the wrapper, checker and test bench (parameter ``ClockGate`` of the wrapper, passed to the cell).
``jice_sched_wrr`` also carries concurrent assertions of its own in the RTL (grant one-hot and to a
candidate, no grant in the
reload cycle, a refused grant held, credit rising only at a reload, the waiting bound), which every
top-level test runs.

Beyond the cells, three proofs cover crypto core logic whose correctness rested on a written
argument (section "Crypto core: inline GHASH take and pending-FIFO room"), four the
bookkeeping of the AES-CMAC chaining unit ``jice_cmac_chain`` (section "AES-CMAC chaining
unit"), and two equivalence proofs compare RTL modules with their copies carrying a mutant of
the mutant table (section "Equivalent mutants"; deliberate test bugs document).

Running
=======

``dv/formal/run_formal`` runs every ``dv/formal/*/*.sby`` inside its own folder (the ``[files]``
paths are relative to it) with the work directories in ``build/formal/``. It prints one line per
run, ``PROVED``, ``FAIL`` or ``UNDECIDED`` for a proof and ``COVERED`` or ``FAIL`` for a cover
run, then ``N proved, N failed``; it exits non-zero unless every proof is proved and every cover
point reached. A proof is undecided on an UNKNOWN or TIMEOUT status, or without a status when
the time limit ended ``sby``; it counts as a failure. FAIL, ERROR, and no status after ``sby``
ended by itself, are failures. A ``.sby`` file with a line ``# known-undecided: REASON`` is a
proof listed in the known issues as undecided: only an undecided result of it prints
``KNOWN-UNDECIDED`` and leaves the run passing (counted in the line ``N listed undecided
proofs``); its FAIL or ERROR fails the run like any other. No file of the suite carries the
line at present. ``FORMAL_TIMEOUT`` (seconds of wall time, default 1200) bounds each ``.sby``;
a header line ``# formal-timeout: SECONDS`` replaces it for that file. Up to ``FORMAL_JOBS``
(default: the number of cores) ``.sby`` files run at once, those with such a header line first
(``c10`` and ``pend_room_cover``, the two longest, carry the default 1,200 s so that they start
first), and the lines are printed in file order once all have ended. The longest file takes
168 s of CPU time (section "Results"), a seventh of the limit.
``dv/formal/run_formal NAME...`` runs only the named ``.sby`` files (base names). Before any
file of ``dv/formal/mutant_eq`` runs, ``dv/formal/mutant_eq/make_copies`` writes the mutated
copies it compares into ``build/formal/mutant_eq/`` (a failure to write one fails the run).

The Verilator runs are ordinary test folders (``dv/formal/<cell>/test.conf``) and run with
``make test``.

Method
======

* **Wrapper.** The formal wrapper instantiates the cell with every input free, adds the
  environment assumptions and a small reference, and asserts the contract against the reference
  through the ports only; no property reads a signal inside the cell (the lemmas of the
  AES-CMAC chaining unit, and of the mutant miters, do: see their sections). The cells' own
  ``JICE_ASSERT`` checks are compiled out (``read_slang -DJICE_NO_ASSERT``); they run in the
  Verilator tests.
* **Frontend limits.** Through ``read_slang`` a proof takes immediate assertions and clocked
  assertions of one expression: ``|=>`` is written with ``$past`` or, in the FIFO and spill
  register wrappers, with a register of the last cycle's value that the reset clears;
  ``$stable`` and ``$onehot0`` are not available and are written out (``x == $past(x)``,
  ``(v & (v - 1)) == 0``). Neither an ``initial`` assumption nor ``$initstate`` is read, so a
  register with an initializer marks the first cycle (``init_q``) and the reset is assumed low
  there.
* **Reset.** Reset is asserted in the first cycle and then free (any cycle, any length) for the
  single-clock cells; the properties are disabled while it is low.
* **Clock gates.** With ``ClockGate = 1`` ``jice_fifo`` and ``jice_spill_reg`` clock each entry
  through a ``jice_clk_gate`` (``jice_gated_reg``), read in its latch-and-AND form (the
  platform's ICG cell has the same function; its mapping is simulated by the clock gate unit test
  ``clk_gate_asap7``). Their
  proofs run with ``multiclock on``: the clock is a free input, every solver step is half a
  period or longer, and the latch and the gated clocks are modelled as in silicon, so a gate
  that opens in the wrong cycle or never closes fails the proof. Because the solver may then
  place an asynchronous reset pulse between two clock edges, a ``$past`` of a wait before that
  pulse would bind the cycle after it; the last cycle's values are therefore kept in registers
  that the reset clears. ``test_en_i`` is tied low (scan is not a functional mode of the
  gated cells: with every gate open an entry takes the input on every edge).
* **Data.** The payload type is ``logic [7:0]``. The cells move the payload without looking at
  it, so eight bits stand for any width; the tracked-word check catches any mix-up of words.
* **No loss, duplication or reordering** (FIFO, spill register): a reference count follows pushes
  minus pops. A free input ``track_i`` picks any pushed word; the wrapper stores its data and the
  number of entries ahead of it, decremented on each pop. The word must stay inside
  (``TrackedInside_A``) and be at the output with its data once nothing is ahead
  (``TrackedHead_A``). As the solver may pick every word, this holds for all words.
* **Engine.** Every proof uses ``abc pdr`` (property-directed reachability), which finds an
  inductive invariant and gives an unbounded, complete proof, except ``c15`` and the four
  ``cmac_chain`` proofs: k-induction (``smtbmc yices``), complete as well once the base case and
  the induction step both pass; no result below is a bounded one.
  ``sby`` runs ABC's ``pdr`` with ``-v -l``: ``-l`` selects ABC's anytime schedule, which ends a
  pass of pdr when a slice of ABC's clock is used up and starts the next one from the clauses
  found so far. ABC's clock counts wall-clock time (its pdr reported 80 to 204 s for runs of
  about 32 s of CPU time on a loaded machine), so on that schedule the work a run does, and its
  CPU time, change with the load. A file whose engine line is ``abc ... pdr -l`` gives ``-l``
  once more, which toggles the anytime schedule off: pdr then takes the same steps in every run.
  ``abc scorr; dc2; pdr -l`` (the pending-FIFO proofs) first merges registers that are
  sequentially equivalent (ABC's signal correspondence, proved by induction) and rewrites the
  logic (``dc2``); both keep the property's truth, and a counterexample is still written for the
  model ``sby`` built (the fault check below produced one).
  ``smtbmc yices`` in prove mode (k-induction, depth 20) was tried on the FIFO, spill register and
  both arbiters and returned UNKNOWN: through the ports only, the properties are not k-inductive
  without invariants on the cells' internal registers, which the wrappers do not read.
* **Lemma.** The waiting bound of ``jice_sched_wrr`` (45 accepted grants at N = 3, counters up to
  15 per queue) was left undecided by ``abc pdr`` on its own at N = 3 (three outputs still open
  after 9 minutes, when the run was stopped). The wrapper therefore also asserts its inductive
  form, ``WaitCredit_A``, on the reference state only (credits, holder, waiting counts): a queue
  with credit waits at most for the credit of the queues from the holder up to it in round-robin
  order; without credit, its waiting count plus the other queues' credit is at most 15 (N - 1);
  as the last holder without credit it has waited for no grant. With it, every property is
  proved at N = 2 and 3.
* **Non-vacuity.** A cover run per cell (``*_cover.sby``, ``smtbmc yices``, bounded to the given
  depth; it stops once every cover point is reached, so the depth bounds only a run that fails)
  must reach every cover point under the same assumptions: full levels, a tracked word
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

Run on Yosys 0.69 with SymbiYosys 0.68 (``dv/formal/run_formal``, 3 minutes in all on a loaded
machine; times are wall clock):

=============================  ==============================  ========  ============  =======
Proof (``.sby``)               Configuration                   Engine    Result        Time
=============================  ==============================  ========  ============  =======
fifo_d1 .. fifo_d4             Depth 1, 2, 3, 4; T 8 bits;     abc pdr   PROVED (4)    0-6 s
                               ClockGate 0
gated_fifo_d1 .. d4            ClockGate 1, as above,          abc pdr   PROVED (4)    2-33 s
                               clock free
spill_reg                      T 8 bits, ClockGate 0           abc pdr   PROVED        < 1 s
gated_spill_reg                ClockGate 1, clock free         abc pdr   PROVED        1 s
rr_arb_n2_lock0 .. n3_lock1    N 2, 3; Lock 0, 1; T 8 bits     abc pdr   PROVED (4)    1-2 s
wrr_arb_n3_w2                  N 3, WeightWidth 2              abc pdr   PROVED        1 s
wrr_arb_n3_w2_stable           as above, CheckStable 1         abc pdr   PROVED        1 s
sched_wrr_n2, sched_wrr_n3     jice_sched_wrr, N 2, 3          abc pdr   PROVED (2)    5, 48 s
                                                               (n3: -l)                (2, 16 s
                                                                                       CPU)
hs_cdc                         T 8 bits, two free clocks       abc pdr   PROVED        6 s
ghash_take_bc, _zgw            jice_ghash, body-controller,    abc pdr   PROVED (2)    12, 37 s
                               zonal-gateway; clock free
pend_room_bc                   pending FIFO, jice_gcm_lend,    abc       PROVED        17 s
                               jice_ghash; body-controller     scorr,                  (5 s CPU)
                                                               pdr -l
pend_room_zgw_zgw              as above, zonal-gateway         as above  PROVED        99-230 s
                                                                                       (38-45 s
                                                                                       CPU)
c10_bc, c10_zgw                mutant miter, jice_ctx_hpow     abc pdr   PROVED (2)    84, 290 s
                                                               -l                      (24, 106 s
                                                                                       CPU)
c15                            mutant miter, jice_wdma_agen,   smtbmc    PROVED        15 s
                               body-controller                 yices,
                                                               k-ind. 4
cmac_chain_slot                jice_cmac_chain, body-          smtbmc    PROVED        20 s
                               controller, Slots 2, pool 4,    yices,
                               with lemmas; clock free         k-ind. 3
cmac_chain_count               as above                        as above  PROVED        23 s
cmac_chain_mac                 as above                        as above  PROVED        22 s
cmac_chain_fixed               as above, AesFixedLatency 3:    as above  PROVED        23 s
                               all three claims at once
=============================  ==============================  ========  ============  =======

The proofs below hs_cdc were run one by one (``sby`` on each file, times on a machine with a
load average of about 25), inside ``dv/mutants/run_mutants c10 c15`` (``EQUIVALENT`` for both,
each with its cover run) and in ``make formal`` (below); their cover runs (``ghash_take_cover``
bc and zgw 24 steps, ``pend_room_cover`` bc and zgw 60 steps, ``c10_cover`` 40, ``c15_cover``
20) reached every cover point. The four ``cmac_chain`` times are of one ``make formal`` run on
this RTL; ``cmac_chain_cover`` and ``cmac_chain_fixed_cover`` (pool of 8) reached every cover
point. The rows of ``sched_wrr``, ``pend_room`` and ``c10`` are
of the engines they have now (``-l``: pdr's fixed schedule, section "Method"), measured in the
``make formal`` run below (``pend_room_zgw``: that run and five runs of the file alone, each
with the same invariant of 496 clauses at frame 31; wall times on two cores shared with up to
five other proof runs). On the anytime schedule, with the H-power register in its wrapper, the
zonal-gateway pending-FIFO proof took 76 to 987 s of CPU time, and a run stopped after 242 s of
CPU time had no result.

``dv/formal/run_formal`` (what ``make formal`` runs) on this tree with ``FORMAL_JOBS=2`` under
``taskset -c 3,4``, the two cores shared during the whole run with a second formal run of two
files at a time: closing lines ``24 cover runs reached all their cover points``, ``0 listed
undecided proofs`` and ``29 proved, 0 failed``, in 12 min 43 s of wall time and 592 s of CPU
time (user plus system, ``/usr/bin/time``). The longest files, CPU time (sby's process time)
and wall time: ``pend_room_cover`` zonal-gateway 168 s (500 s) and body-controller 15 s,
``c10`` zonal-gateway 106 s (290 s) and body-controller 24 s, ``c15`` 41 s, ``pend_room_zgw``
38 s (108 s), ``gated_fifo_d4`` 36 s, ``ghash_take_zgw`` 26 s, ``sched_wrr_n3`` 16 s; every
other file under 15 s (``c15_cover`` 9 s). The default limit of 1,200 s is seven times the
longest CPU time and more than twice the longest wall time of this shared run. A second run,
the two cores shared with one other proof: the same closing lines in 10 min 53 s of wall time
and 526 s of CPU time (``pend_room_cover`` zonal-gateway 133 s, ``c10`` zonal-gateway 97 s,
``pend_room_zgw`` 43 s).

Closing line: ``19 proved, 0 failed`` (again after the two cells became one each with the
``ClockGate`` parameter and ``clear_i`` on both spill register variants). The 17 cover runs (FIFO
and gated FIFO Depth 1 to 4 at
depth 16 and 32 solver steps, spill register 16 and gated spill register 32, rr_arb four
configurations 20, wrr_arb 24, sched_wrr at N = 3 60, hs_cdc 100) reached every cover point.
``jice_sched_wrr`` at N = 4 was also tried (``abc pdr``, the same wrapper): 15 of its 23
assertions were proved and the rest still open when the 20-minute limit ended the run; it is
not in the suite, as an undecided proof would fail ``make formal``.

Fault check of the new proofs (copies in ``build/`` only, on the earlier separate gated cells):
the gated FIFO with every entry written on a push, and with the entry gates always open, failed
``OutStable_A`` and ``TrackedHead_A``; the gated spill register without the clear of entry A
failed ``ClearOut_A``,
with entry B cleared while full ``TrackedHead_A``; ``jice_sched_wrr`` with the new round starting
at the last holder, with weight 0 giving no credit, with a held grant kept without credit, with
the round end counting landed descriptors instead of work, and with the holder searched last,
failed ``Order_A``, ``CreditMatch_A``, ``GntToCandidate_A``, ``CreditMatch_A`` and ``Order_A``
respectively at N = 3. Three of these run in Verilator (``formal_sched_wrr_sva``) failed there
too (``Order_A`` of the checker twice, the cell's own ``GntToCandidate_A`` once).

The Verilator runs (``make test``; 200,000 cycles each, seeds fixed in ``test.conf``, resets in
the middle of traffic) pass for all cells: ``formal_fifo_sva``, ``formal_spill_reg_sva``,
``formal_gated_spill_reg_sva``, ``formal_rr_arb_sva``, ``formal_wrr_arb_sva``,
``formal_wrr_arb_stable_sva`` (the SVA form of ``wrr_arb_n3_w2_stable``), ``formal_hs_cdc_sva``,
``formal_sched_wrr_sva`` and ``formal_sched_wrr_n8_sva``. Seeds 11 to 13 at 300,000 cycles were
run on the cells before the gated forms and ``jice_sched_wrr`` were added.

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
  Assumptions as for the FIFO (no flush); ``clear_i`` free on every cycle. Assertions: level
  within 0..2; ``out_valid_o`` iff not empty and ``in_ready_o`` iff fewer than two words: both
  are functions of the reference count, a register, so neither follows the other side
  combinationally (the cell cuts valid and ready) and a word moves every cycle in steady flow;
  tracked word; output stability; ``ClearOut_A`` (after a cycle with ``clear_i``, an empty
  output shows zero: the clear reaches the output entry without touching a valid word, which the
  tracked-word and stability assertions check).

jice_fifo and jice_spill_reg with ClockGate = 1
  The same wrapper, assumptions and assertions (``ClockGate = 1``), with the clock free (section
  "Method", clock gates). The same properties hold: the gated storage adds no latency, keeps the
  ready-from-level behaviour, and writes exactly the entry at the write pointer on a push.

jice_sched_wrr (N 2, 3 and 4; weights of 4 bits)
  Assumptions: reset first; a landed descriptor is work (``LandedIsWork_M``); an acceptance
  only with a grant (``AcceptWithGrant_M``). Landed and work bits, weights (any change on any
  cycle) and acceptance are otherwise free. The reference follows the specification's rounds:
  at a round end (no queue with work has credit left, some queue has work) every queue gets
  max(weight, 1) credits and the holder moves to the queue after it; an accepted grant takes one
  credit of its queue and makes it the holder. Assertions: ``GntOneHot_A``, ``GntMatch_A``,
  ``GntToCandidate_A`` (a landed descriptor and credit), ``GntWhenCandidate_A`` (work
  conserving), ``NoGntAtRoundEnd_A``, ``Hold_A`` (a refused grant stays while its queue has a
  landed descriptor), ``Order_A`` (otherwise the grant is the first queue with a landed
  descriptor and credit in round-robin order from the holder, the holder first),
  ``CreditMatch_A`` (``credit_o`` equals the reference), ``CreditNotNegative_A``,
  ``WaitBound_A`` (a queue that keeps a landed descriptor sees at most 15 (2N - 3) accepted
  grants of others before its own: 15, 45 and 75 at N = 2, 3, 4) and its inductive form
  ``WaitCredit_A`` (section "Method"). Cover points: ``WaitMax_C`` (the bound is reached, so
  it is tight), ``FullTurn_C`` (15 grants in a row to one queue while another waits),
  ``HeldAccept_C``, ``RoundEnd_C``.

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
(destination slower and faster) and releases the resets through ``jice_rst_sync``. The FIFO
bench runs Depth 1 to 4 of ``jice_fifo`` with ``ClockGate`` 0 and 1 (eight instances); the
spill register bench runs ``jice_spill_reg`` with ``ClockGate = 0`` (``formal_spill_reg_sva``)
or, with ``-GClockGate=1``, the gated variant (``formal_gated_spill_reg_sva``), both with
``clear_i`` high in one cycle of eight; the scheduler's WRR bench runs N = 3
(``formal_sched_wrr_sva``)
and N = 8 (``formal_sched_wrr_n8_sva``, the zonal-gateway queue count, beyond the proofs), with
work and landed descriptors after random read latencies, weights changing per phase and on any
cycle, random acceptance and resets in traffic. A test passes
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

Crypto core: inline GHASH take and pending-FIFO room
=====================================================

Both rest on the crypto core document ("GHASH and the lent slots"; "Credits and FIFO depths", the
pending FIFO paragraph) and were checked only by the core's assertions ``InlGhashTake_A`` and
``PendRoom_A`` in simulation. Each is now proved on the smallest set of modules that holds its
logic, with every input free but for assumptions that the crypto core's simulation asserts
where the core drives them.

Inline GHASH take (``dv/formal/ghash_take``, ``jice_ghash_take_fv``)
  Module: ``jice_ghash`` (both look-aheads, the multiplier priority: inline block, lent slot,
  look-aside block). Free: both streams' blocks and flags, both streams' H powers, the lent slots,
  the purge. Assumptions on the inline stream only: reset first; a refused H-power offer holds
  (``HpowHold_M``); the H powers of a hash are offered no later than its first block
  (``HpowAhead_M``: while a first block is offered, or first blocks were taken whose powers were
  not, ``hpow_valid_i`` is high). Claim: ``InlTake_A``, an offered inline block is always taken.
  Lemma ``FirstsRange_A``. Fault check (copies in ``build/`` only): without ``HpowAhead_M`` the
  proof fails in 3 steps (a held first block without its powers stops the look-ahead), and with
  the inline grant also waiting for a lent slot (``issue[StreamInline]`` and
  ``!lend_valid_i``) it fails in 3 steps.
Pending-FIFO room (``dv/formal/pend_room``, ``jice_gcm_pend_fv``)
  Modules, connected as ``jice_gcm_core`` connects them: the pending FIFO (``jice_fifo``, Depth
  PendDepth = LendBurst + 1 + q, clock-gated entries), the lent-slot unit (``jice_gcm_lend``,
  LendLimit = PendDepth - q, with its arbiter and two-entry register) and ``jice_ghash``.
  Free: a block leaving the AES for one stream per cycle at most (``OneArrival_M``: the AES
  output is one block per cycle, and the core sends it to one stream by the delay entry's stream
  bit), blocks and flags, both streams' H powers, both lenders' requests, the purge. Assumptions:
  reset first; ``HpowHold_M`` (valid only: a refused offer stays valid; the H-power data are
  free in every cycle, which assumes less than the core guarantees, as the data reach only the
  multipliers, which the property does not read) and ``HpowAhead_M`` for each stream; the GHASH
  clock runs in every
  cycle (``gate_en_i`` high: the core keeps its gate open while the pending FIFO holds a block, a
  slot is offered or a block is in flight, crypto core document "Clock gating", and a closed gate
  is a cycle in which none of this logic moves). Claim: ``PendRoom_A``, a look-aside block never
  finds the pending FIFO full, so no admission credit is needed. Fault check: the lent offer
  allowed up to a full FIFO (LendLimit = PendDepth) fails in 35 steps; one entry less
  (PendDepth = LendBurst + q with LendLimit kept at LendBurst + 1) fails in 39 steps, so the
  depth is tight; PendDepth 1 or 2 smaller with LendLimit = PendDepth - q still proves (the
  bound is LendLimit + q - 1 blocks). With the H-power data free and the engine of
  ``pend_room_zgw.sby`` (``abc scorr; dc2; pdr -l``) the first two faults were run again at
  zonal-gateway on copies in ``build/``: both end ``FAIL`` with ``PendRoom_A`` failed at step
  41 of the counterexample that ``sby`` replays (31 and 27 s of CPU time).
  Model: yosys keeps none of the GHASH datapath in the proof's model (the multipliers, the
  accumulators and the data bits of the FIFO and look-ahead entries drive nothing the
  property or the assumptions read, and ``opt_clean`` removes them): at zonal-gateway the
  AIGER model (``model/design_aiger.aig``) has 166 latches (83 registers; the free clock
  doubles them), and ``scorr`` leaves 135. With a register of the last H powers in the
  wrapper, as the hold assumption had compared them, it had 2,214 latches, 2,048 of them for
  the 1,024 bits of that register, and pdr's run time spread over 76 to 987 s of CPU time.
Simulation of the assumptions (``dv/formal/ghash_take/jice_ghash_take_sva.sv``)
  The checker is bound to both streams of every ``jice_ghash`` instance
  (``jice_ghash_take_bind.sv``) and asserts, as concurrent SVA, ``HpowHold_A`` and
  ``HpowAhead_A`` per stream and ``InlTake_A`` on the inline stream, in the crypto core unit test
  run with it: ``formal_ghash_take_sva_bc`` (``dv/formal/ghash_take``, body-controller, 200
  jobs) and ``formal_ghash_take_sva`` (``dv/formal/ghash_take/zgw``, zonal-gateway, 600 jobs);
  both passed (``dv/bin/run_tests``, 232 s and 308 s with the model builds). ``PendRoom_A`` and
  ``InlGhashTake_A`` stay concurrent assertions of ``jice_gcm_core``, run by every core and
  top-level test. ``OneArrival_M`` holds by construction (one delay-FIFO pop, one stream bit).
Lines the proofs depend on (the RTL of ``jice_gcm_core`` is restated in the wrapper, not read)
  ``jice_gcm_core``: ``PendDepth = LendBurst + 1 + Lanes``, ``LendLimit = PendDepth - Lanes``,
  the pending FIFO's ``in_valid_i (gh_push && la_out)`` and ``out_ready_i
  (gh_blk_ready[StreamLookaside])``, ``gh_blk_valid[StreamInline] = gh_push && inl_out``,
  ``jice_gcm_lend``'s ``pend_count_i (pend_count)`` and ``gate_en_i (gate_en_q)``. A change
  there must be made in ``jice_gcm_pend_fv`` too. ``jice_ghash``, ``jice_ghash_lookahead`` and
  ``jice_gcm_lend`` are read as they are.

AES-CMAC chaining unit
======================

``dv/formal/cmac_chain`` proves the in-flight bookkeeping of ``jice_cmac_chain`` (AES-CMAC
document, "Verification", which lists the lemmas) at body-controller with ``Slots`` = 2 and a
pool of 4 blocks (the smallest the unit allows), the clock free and the clock gates of its RAM
rows modelled (``jice_cmac_chain_fv``), by k-induction with lemmas that read the unit's
registers by hierarchical name (asserted and proved with the claims, never assumed). Every
input is free. Assumptions: reset in the first cycle only (no reset under traffic is proved);
CMAC items only; a first block names a job tag with no message in progress, a later block one
whose message is open; the AES returns only a slot that has a block in the AES, with the last
flag it was issued with, at any time (the iterative AES), or, in ``cmac_chain_fixed``
(``AesFixedLatency`` = 3, the delay line and the pick in the cycle a block leaves the AES),
exactly 3 cycles after the request was taken.

* ``cmac_chain_slot``: ``AesSlot_A`` (a request names a slot below ``Slots`` with no block in
  the AES) and ``AesHold_A`` (a refused request is held).
* ``cmac_chain_count``: ``Blocks_A``, the blocks taken and not yet requested fit the pool and
  stage I.
* ``cmac_chain_mac``: ``MacLive_A``, a MAC ends a complete message in progress (its job's first
  and last blocks were taken, no MAC of it yet).
* ``cmac_chain_fixed``: the three claims at once at the fixed latency.

At a pool of 8 blocks the request and block-count proofs were not decided in 1,200 s by abc pdr
without the lemmas, nor in 900 s with them (abc pdr, k-induction), so every proof runs at the
smallest pool; the cover runs (``smtbmc yices``) use a pool of 8. Faults planted in copies of the
unit (AES-CMAC document, "What was run") fail ``cmac_chain_fixed``.

Equivalent mutants
==================

``dv/formal/mutant_eq`` holds a miter per mutant that survived its test: the original module and
its copy with the fault (``make_copies`` applies the row of ``dv/mutants/mutants.tsv`` exactly
as ``dv/mutants/run_mutants`` does and renames the module), both fed the same free inputs from
the same initial state (reset in the first step; the registers without reset and the gated
clocks assumed equal there, as one power-up state feeds both), with ``test_en_i`` low and the
clock free (multiclock: the clock gates are modelled as in silicon, so a gated register captures
its D input only at an edge its enable opened). The claim is that the outputs are equal at every
step; lemmas, asserted as well, state that the copies' registers are equal (they read the
copies' registers by hierarchical name), which makes the claim inductive. A cover run per miter
shows that the cycles in which the copies differ are reached.

c10 (``jice_ctx_hpow``, reset value of ``issued_q`` 1 instead of 0; ``c10.sby``)
  Every output equal at every step, except the payload of the lent multiply request, which is
  equal whenever ``hkey_mul_valid_o`` is high and outside reset and the cycle after it (a
  valid/ready payload has no meaning without its valid; the consumer, ``jice_gcm_lend``'s
  arbiter, passes it on only with valid). ``issued_q`` itself is equal from the first clock edge
  after reset. Body-controller and zonal-gateway, ``abc pdr``. Cover: the copies' ``issued_q``
  differ after reset, a product request is taken, the computation ends.
c15 (``jice_wdma_agen``, default of ``split_left_d`` 0 instead of ``split_left_q``; ``c15.sby``)
  Every output equal at every step, and every register, FIFO entry and gated clock of the two
  copies equal (``split_left_q`` among them): the register is clocked only through
  ``u_split_pos_cg``, opened by the two branches that assign it. Body-controller (the flop build
  of the segment FIFO), k-induction (``smtbmc yices``, depth 4). Cover: a burst of a multi-burst
  segment leaves, and a burst is held under backpressure with the copies' ``split_left_d``
  different (steps 7 and 15 of 20). The cover run assumes the miter's assertions
  (``chformal -assert -assert2assume`` in ``c15_cover.sby``), which ``c15.sby`` proves on the
  same wrapper and files: an invariant of every reachable state removes no reachable trace, so
  each cover point is reached exactly when it is reached without them, provided ``c15`` is
  proved as well (``make formal`` runs both and fails otherwise; ``run_formal c15_cover`` alone
  does not run ``c15``). With the assertions left as they were, yices took 48, 114 and 213 s of
  wall time for steps 11, 12 and 13 on a loaded machine (the file took 405 to 447 s in whole
  ``make formal`` runs); with them assumed, the run took 7 s of CPU time.

Fault check (copies in ``build/`` only): a c10 copy that also keeps ``issued_q`` outside HP_MUL
fails ``EqIssued_A`` in 3 steps; a c15 copy whose clock gate is always open
(``split_pos_en = 1``) fails at the first step, as does one with an inverted ``idle_o``. A first
version of the miters compared the clock-gate latches by hierarchical name: through
``read_slang`` such a reference turned the latch into a constant and no gated register loaded
(a copy with the gate always open passed 30 steps of BMC), so the lemmas compare the gated
clocks (``clk_o`` nets) instead, and the cover runs check that the gated registers load.

Not proved
==========

* Liveness: the proofs are safety properties. Fairness is proved as a bound in grants (ended
  grants of others for ``jice_rr_arb``, accepted grants for ``jice_wrr_arb`` and
  ``jice_sched_wrr``), not in cycles; a
  grant needs the consumer to take transfers, and under Lock an endless packet blocks the other
  inputs by design. That a word put into ``jice_hs_cdc`` eventually arrives is not proved (it
  needs both clocks to keep running); the cover run shows that words do cross.
* Only the configurations in the table; other Depth, N, Lock and WeightWidth values and payload
  types other than 8 bits (see Data above) are not proved. ``jice_cmac_chain`` is proved at two
  slots with a pool of 4 blocks, with reset in the first
  cycle only; the shipped sizes (6 and 24 slots, pools of 512 and 2,048 blocks) rest on the unit
  and top-level CMAC tests. ``jice_sched_wrr`` is proved at N = 2,
  3 and 4; the shipped configurations use N = 8 (zonal-gateway) and 2 (body-controller), so
  zonal-gateway's eight queues rest on the Verilator run at N = 8 (``formal_sched_wrr_n8_sva``)
  and on the top-level tests, not on a proof. The crypto core proofs and the c10 miter run at
  body-controller and zonal-gateway, the c15 miter at body-controller only (the zonal-gateway
  segment FIFO is the RAM build, ``jice_ram_fifo``).
* The pending-FIFO proof takes the GHASH clock as always running (``gate_en_i`` high) and
  restates the core's connections (section "Crypto core"); the look-aside H powers' timing is
  asserted in simulation by the bound checker, not proved.
* The mutant miters compare the modules with ``test_en_i`` low; with the scan enable high every
  gated register loads on each cycle and c15 would show (scan is not a functional mode).
* The gated cells with ``test_en_i`` high (scan), and the ICG cell mapping
  (``JICE_ASAP7_CELLS``): the proofs read the latch-and-AND model of ``jice_clk_gate``.
* ``jice_hs_cdc``: no metastability model (the synchronizers are ideal two-flop delays, so their
  depth is not checked), and a reset of one clock domain alone during a crossing is not covered;
  the integration guide requires both resets asserted together.
* Inputs outside the contract (a producer withdrawing an offer, ``gnt_accept_i`` without a
  grant) are not covered; the cells' behaviour for them is unspecified.
* X propagation, the cells' own ``JICE_ASSERT`` checks (compiled out in the proofs; they run in the
  Verilator tests), synthesized netlists, and the other common cells (RAMs, the clock gate
  itself, ``jice_sync``, ``jice_rst_sync``) are not proved.
