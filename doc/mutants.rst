=====================
Deliberate test bugs
=====================

``make mutants`` (``dv/mutants/run_mutants``) applies each one-line RTL fault of
``dv/mutants/mutants.tsv`` to its own copy of the repository (``build/mutants/<id>``, never to
the product) and runs the test named for it there. The table holds two parts: 30 faults on lines
drawn at random across the units, half in control logic, and the six faults chosen by hand
before the draw (kept as a second part, run the same way). Each row gives the old text (found
exactly once in its file), the new text, the test and, for a survivor, the equivalence proofs
that show it equivalent to the original (``equivalent:NAME,...``, files of
``dv/formal/mutant_eq``) or the reason it is waived. No row is waived.

Rules of the run:

* A kill is a failing test verdict: a ``TEST FAILED`` or ``%Error`` line, that is a failed check
  of the testbench, an assertion (of the testbench or of the RTL) or the testbench's cycle
  watchdog. A passing test, a build error, a wall-clock time-out, a crash, a run without a
  verdict, a known failure and an old text not found exactly once are not kills.
* Baseline: each test of the table runs first on the unmutated tree (the repository itself),
  printed as a ``BASELINE`` line; a mutant whose test fails there is not judged (not a kill),
  and a failing baseline fails the run. A unit test's baseline runs at the C++ optimization
  that ``make test-rest`` gives its model (``TEST_CXX_OPT`` and ``TEST_O1``, which the Makefile
  passes to both), so that ``make check`` reuses the models that test-rest built; a top-level
  test's at the copies' level, unless ``MUTANT_BASELINE_COV`` names the folder of a coverage run
  of the same checkout (``make check`` passes ``build/cov``, its coverage part having just run
  every top-level test): a PASS there is the test's baseline, printed with the folder's name.
* Each copy builds its model without C++ optimization (``MUTANT_CXX_OPT``, default ``-O0``,
  passed to ``dv/bin/run_test`` as ``TEST_CXX_OPT``, which then allows five times the test's
  wall-clock limit): a copy's model runs one short test, and the model of ``top_smoke_bc``
  built and ran in 186 s of CPU time at ``-O0`` against 452 s at ``-Os`` (measured once on a
  loaded machine). The tests of ``MUTANT_O1`` (the Makefile's ``CI_MUTANT_O1``: ``inline_bc``,
  whose run takes 22 s at ``-O1`` and 226 s at ``-O0``) are built at ``-O1``, as their runs at
  ``-O0`` would cost more than the build saves.
* The copies of top-level tests start first, then those of the crypto core unit tests (the
  largest builds), so that no long build is left to run alone at the end.
* Up to ``MUTANT_JOBS`` mutants (default: one per core, 1 to 4) run at once, each test with
  ``VERILATOR_JOBS=2``;
  ``dv/mutants/run_mutants ID...`` runs only the rows named. Each copy keeps its test logs under
  ``build/mutants/<id>/build/tests/``; its model build is removed after the run.
* A survivor whose row names equivalence proofs runs them (``dv/formal/run_formal NAME...``:
  the proof and its cover run); it counts as equivalent only when every one is proved and every
  cover point reached, otherwise (failed, undecided, not run) as survived.
* The run prints one line per mutant (``KILLED``, ``SURVIVED``, ``EQUIVALENT`` or ``WAIVED``)
  and closes with the sums of the CPU times of the baselines' and copies' model builds and
  runs, the wall time and ``N killed, N survived, N waived, N proved equivalent``. It fails on any
  survivor that is neither proved equivalent nor waived and when more than two are waived.
* Each test is the fastest one that should catch the fault in the smallest configuration that
  has the line: a unit test at body-controller where the unit has one (the common cells: their
  Verilator property benches under ``dv/formal/``), otherwise a top-level test at
  body-controller. Exceptions: d03 (the line exists only where the multiplier latency is below
  q, the mid-range test configuration) and c14 (below).

The draw
========

``dv/mutants/draw`` (with ``dv/mutants/draw.awk``) lists the candidate lines, tags each with a
class and shuffles each class; its output is committed as ``dv/mutants/draw.txt`` (class,
file:line, line text; 60 lines per class in drawn order, with the candidate counts and the
RTL tree it read). The draw was made once, on the RTL tree named in ``draw.txt``; the table
keeps those lines when later edits move them (the old text, not the line number, locates a
fault). Three drawn lines moved to another file after the draw: the clock-gated FIFO
``jice_gated_fifo`` was folded into ``jice_fifo`` (c04, c06: the same statements there) and
the spill register's entry A moved from its register block to its next-value logic (d05: the
same fault on the moved statement); the table names both places.

Candidate lines
  Every ``rtl/**/*.sv`` file except the ASAP7 technology mappings (``*_asap7.sv``) and the
  packages that hold only types and constants (a ``*_pkg.sv`` without a function; in the other
  packages only function bodies count). After comments are removed, a logic line is an
  assignment (``assign``, ``=``, ``<=``, ``return``), a condition (``if``, ``else if``, a case
  head, a ``for`` head), a case item, or a continuation line of a statement or condition that
  spans lines. Not logic: declarations, ``begin``/``end``/``else``, port and parameter lists,
  instance connections, assertion and other macro calls, the register template ``x_q <= x_d``,
  reset conditions, lint sinks (``unused_*``), and the bodies of functions whose arguments are
  all ``int``, ``bit`` or the configuration record (elaboration-time constants).

Class
  Conditions, case items and ``for`` heads are control. An assignment takes the class of its
  target name, a line inside a function that of the function's name: the name, split at ``_``
  with the ``_d``/``_q``/``_i``/``_o`` suffix dropped, is control when a word is a control word
  (valid, ready, state, counters, pointers, flags, enables, selects, lengths, addresses,
  statuses: the list ``CONTROL_WORDS`` in ``dv/mutants/draw``), else datapath when a word is a
  data word (data, key, tag, byte, block, hash, mask and strobe buses, GF and S-box operands:
  ``DATA_WORDS``), else control. A continuation line takes its statement's class. The rule is
  mechanical, so a few lines land in a class a designer would not pick (for example the list
  entry index ``ent`` of the scheduler counts as datapath through the word "entry").

Command and seed
  ``dv/mutants/draw > dv/mutants/draw.txt``; each class is shuffled apart with
  ``shuf --random-source=<(yes jice-mutants)`` (GNU coreutils). 4,212 control and 518 datapath
  candidate lines. The table takes the first 15 usable lines of each class in drawn order.

Skipped lines
  A drawn line on which no meaningful one-line fault exists was skipped to the next line of its
  class (also listed in the table's comments):

  ========  ========================================  ==============================================
  Class     Line (drawn position)                     Reason
  ========  ========================================  ==============================================
  control   rtl/fmt/jice_fmt_item.sv:486 (1st)        ``in_job_d`` feeds only the assertions
                                                      StartOutsideJob_A and ItemInsideJob_A: a
                                                      fault there is a checker fault
  control   rtl/core/jice_gcm_admit.sv:121 (5th)      ``inl_routed`` feeds only InlRoute_A
  control   rtl/dma/jice_wdma_short_wr.sv:224 (6th)   ``win_seq_q <= req_i.seq``: a pipeline
                                                      register copying one field (pass-through)
  control   rtl/fmt/jice_fmt_rdreq.sv:205 (8th)       ``req_wait`` feeds only ReqStable_A
  control   rtl/core/jice_gcm_core.sv:401 (9th)       ``gh_blk_valid[StreamLookaside] =
                                                      pend_out_valid``: a wire between instances
  datapath  rtl/inline/jice_inl_egress.sv:145 (14th)  ``tb_in.data = oblk_i.data``: a field copied
                                                      into a FIFO entry (pass-through)
  datapath  rtl/core/jice_gcm_core.sv:402 (15th)      ``gh_blk[StreamLookaside] = pend_out``: a
                                                      wire between instances
  ========  ========================================  ==============================================

The table
=========

Old and new text in full are in ``dv/mutants/mutants.tsv``; the fault column says what changes.
Result: of the last ``make mutants`` (see "Runs"), with what caught the fault.

Part 1, drawn
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 22 30 14 21

   * - Id
     - Class
     - Line
     - Fault
     - Test
     - Result
   * - c01
     - control
     - ``rtl/fmt/jice_fmt.sv:383``
     - the policy's queue mask no longer checked
     - ``top/top_keys_policy_bc``
     - killed: completion record: ST_POLICY expected
   * - c02
     - control
     - ``rtl/aes/jice_aes_round.sv:274``
     - stage-2 meta taken from the round input (stage skipped)
     - ``unit/aes_bc``
     - killed: meta check of the AES bench
   * - c03
     - control
     - ``rtl/common/jice_rr_arb.sv:55``
     - the last requester in round-robin order wins (first-match dropped)
     - ``formal/rr_arb``
     - killed: assertion RoundRobin_A (property bench)
   * - c04
     - control
     - ``rtl/common/jice_fifo.sv:50`` (drawn at ``jice_gated_fifo.sv:45``)
     - in_ready_o low one entry early (Depth - 1)
     - ``formal/fifo``
     - killed: assertion InReady_A (property bench)
   * - c05
     - control
     - ``rtl/tag/jice_tag.sv:108``
     - hashed-entry count drops to 0 instead of holding
     - ``unit/core_bc``
     - killed: inline frame result against the model
   * - c06
     - control
     - ``rtl/common/jice_fifo.sv:72`` (drawn at ``jice_gated_fifo.sv:67``)
     - read pointer advances on a push instead of a pop
     - ``formal/fifo``
     - killed: RTL assertion NoWriteOverHead_A
   * - c07
     - control
     - ``rtl/dma/jice_wdma_job.sv:419``
     - tag write tagged with the completion index, not the tag index
     - ``unit/wdma_bc``
     - killed: RTL assertion BdoneJobLive_A
   * - c08
     - control
     - ``rtl/sched/jice_sched_issue.sv:167``
     - completion address taken from the tag pointer
     - ``top/top_smoke_bc``
     - killed: completion record not at its address
   * - c09
     - control
     - ``rtl/core/jice_gcm_hpow.sv:164``
     - look-aside set count decremented on a take with a push
     - ``unit/core_bc``
     - killed: idle_o check after every result
   * - c10
     - control
     - ``rtl/ctx/jice_ctx_hpow.sv:160``
     - issued_q resets to 1
     - ``unit/ctx_bc``
     - survived; proved equivalent (``mutant_eq/c10``, "Survivors")
   * - c11
     - control
     - ``rtl/ctx/jice_ctx.sv:482`` (drawn at line 394; the term moved into the port connection
       of ``jice_ctx_drain`` when the sweep and drain control were split out)
     - snapshot load also for zeroize all (all_q term dropped)
     - ``unit/ctx_bc``
     - killed: key-load response later than the specification's timing
   * - c12
     - control
     - ``rtl/ctx/jice_ctx.sv:535``
     - tx_next set to NEXT_PN without the 0 -> 1 rule
     - ``unit/ctx_bc``
     - killed: frame-start PN matches no context version
   * - c13
     - control
     - ``rtl/inline/jice_inl_asm.sv:324``
     - AAD left decremented by 1, not by the bytes emitted
     - ``unit/inline_bc``
     - killed: egress watchdog: no beat for 200,000 cycles
   * - c14
     - control
     - ``rtl/core/jice_gcm_lend.sv:112``
     - lent slot offered at pend_count == LendLimit (< becomes <=)
     - ``unit/core``
     - killed: new check: lent slot offered with 6 blocks pending
   * - c15
     - control
     - ``rtl/dma/jice_wdma_agen.sv:232``
     - split_left_d defaults to 0 instead of holding
     - ``unit/wdma_bc``
     - survived; proved equivalent (``mutant_eq/c15``, "Survivors")
   * - d01
     - datapath
     - ``rtl/ghash/jice_ghash.sv:278``
     - forwarding compares the registered lane (data_lane_q), not the next one
     - ``unit/ghash_bc``
     - killed: RTL assertion FwdData_A
   * - d02
     - datapath
     - ``rtl/sched/jice_sched_list_emit.sv:105``
     - list entry index defaults to 0 instead of holding
     - ``top/top_lists_bc``
     - killed: RTL assertion LrsegExpected_A
   * - d03
     - datapath
     - ``rtl/ghash/jice_ghash.sv:300``
     - forwarding selected with no forwarding path (0 becomes 1)
     - ``unit/ghash_mid``
     - killed: hash value against the model
   * - d04
     - datapath
     - ``rtl/aes/jice_aes_pkg.sv:221``
     - S-box stage 1: ah + al term dropped (al alone)
     - ``unit/aes_bc``
     - killed: AES block against the model
   * - d05
     - datapath
     - ``rtl/common/jice_spill_reg.sv:94`` (drawn at line 77)
     - entry A refilled from the input instead of entry B
     - ``formal/spill_reg``
     - killed: assertion TrackedHead_A (property bench)
   * - d06
     - datapath
     - ``rtl/inline/jice_inl_ingress.sv:231``
     - byte count of a frame: first-beat select inverted
     - ``unit/inline_bc``
     - killed: egress status (tuser) against the model
   * - d07
     - datapath
     - ``rtl/inline/jice_inl_ingress.sv:232``
     - beat byte count taken as a full beat (tkeep ignored)
     - ``unit/inline_bc``
     - killed: egress status of a 17-byte frame
   * - d08
     - datapath
     - ``rtl/regs/jice_regs_apb.sv:280``
     - FLUSH acts with ENABLE = 1 (!ENABLE term dropped)
     - ``top/top_regs_bc``
     - killed: RTL assertion FlushDisabled_A (Q_CTRL written all ones)
   * - d09
     - datapath
     - ``rtl/ctx/jice_ctx_ram.sv:248``
     - ECC events counted only when both readers read (|| becomes &&)
     - ``unit/ctx_bc``
     - killed: ECC event counts of a flipped key bit
   * - d10
     - datapath
     - ``rtl/ctx/jice_ctx_pn.sv:423``
     - PN word written back as zero by default
     - ``unit/ctx_bc``
     - killed: frame-start PN matches no context version
   * - d11
     - datapath
     - ``rtl/aes/jice_aes_pkg.sv:412``
     - AES-256 key step reads window word 6-k instead of 7-k
     - ``unit/aes_bc``
     - killed: AES-256 block against the model
   * - d12
     - datapath
     - ``rtl/ctx/jice_ctx.sv:367``
     - the key stored without the key-size mask
     - ``unit/ctx_bc``
     - killed: context read matches no allowed version
   * - d13
     - datapath
     - ``rtl/inline/jice_inl_ingress.sv:234``
     - frames of exactly the maximum length saturate (> becomes >=)
     - ``unit/inline_bc``
     - killed: egress status of a maximum-length frame
   * - d14
     - datapath
     - ``rtl/aes/jice_aes_round.sv:478``
     - stage-4 data bank loads the stage-3 data instead of zero
     - ``unit/aes_bc``
     - killed: stage-4 data bank not cleared by a purge
   * - d15
     - datapath
     - ``rtl/sched/jice_sched_list_walk.sv:145``
     - list byte sum defaults to 0 instead of holding
     - ``top/top_lists_bc``
     - killed: completion record status against the model

Part 2, chosen by hand
----------------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 22 30 14 21

   * - Id
     - Class
     - Line
     - Fault
     - Test
     - Result
   * - h1
     - datapath
     - ``rtl/aes/jice_aes_pkg.sv``
     - xtime reduction constant 0x1b becomes 0x1d
     - ``unit/aes_bc``
     - killed: AES block against the model (FIPS 197)
   * - h2
     - datapath
     - ``rtl/ghash/jice_gf128_mul.sv``
     - the x^2 term of the GF(2^128) reduction becomes x^3
     - ``unit/ghash_bc``
     - killed: lent product against the model
   * - h3
     - datapath
     - ``rtl/fmt/jice_fmt_item.sv``
     - counter increment over 128 bits, not inc32
     - ``top/top_directed_bc``
     - killed: output byte against the model
   * - h4
     - control
     - ``rtl/tag/jice_tag.sv``
     - tag mask keeps one byte past the tag length
     - ``unit/core_bc``
     - killed: tag of a 13-byte tag length against the model
   * - h5
     - control
     - ``rtl/dma/jice_wdma_wdata.sv``
     - write strobes all ones on every beat
     - ``unit/wdma_bc``
     - killed: write outside every buffer (guard bytes)
   * - h6
     - control
     - ``rtl/common/jice_rr_arb.sv``
     - round-robin priority never moves
     - ``formal/rr_arb``
     - killed: assertion RoundRobin_A (property bench)

Survivors
=========

Three drawn faults survived their first run against the tests of the table:

c14 (``jice_gcm_lend``: a lent GHASH slot offered at ``pend_count_i <= LendLimit``)
  A lent slot may be offered only while the look-aside pending FIFO holds fewer than
  LendBurst + 1 blocks (crypto core document, "Credits and FIFO depths"); the fault allows one
  block more, which the proof of the FIFO depth there does not cover. No test looked at the
  offer against the fill level. New check in the crypto core unit testbench
  (``dv/unit/core/tb_jice_gcm_core.sv``): every new offer on the lend port (not an offer kept
  waiting) is checked against the pending-FIFO count with LendBurst = 5 typed from the
  specification, the run fails when no offer was checked, and a new section requests raw
  products and IV hashes back to back while both streams saturate the core and, at an unrolled
  AES, fails unless offers are seen with 5 or more blocks pending. At body-controller the
  iterative AES leaves gaps between look-aside blocks and the FIFO never comes near the limit
  (0 of 17,650 offers with 5 or more blocks pending in ``core_bc``), so the fault shows only at
  zonal-gateway: its test is ``dv/unit/core``, where 289 of 3,800 offers come with 5 or more
  blocks pending and the fault fails the new check ("lent slot offered with 6 blocks in the
  pending FIFO").

c10 (``jice_ctx_hpow``: reset value of ``issued_q`` 1 instead of 0), proved equivalent
  ``issued_d`` is 0 in every state but HP_MUL and ``state_q`` resets to HP_IDLE, so the reset
  value is replaced at the first clock edge after reset, before any request can issue; until
  that edge it moves only the operand ``hkey_mul_o.h`` while ``hkey_mul_valid_o`` is low. eqy's
  partition-wise comparison finds that raw output different in that cycle, so the proof is a
  SymbiYosys miter of the original and the mutated copy from one reset
  (``dv/formal/mutant_eq/c10.sby``, formal proofs document, "Equivalent mutants"): every output
  equal at every step, the multiply payload whenever it is offered, at body-controller and
  zonal-gateway (``abc pdr``, complete).

c15 (``jice_wdma_agen``: ``split_left_d`` defaults to ``'0``, not ``split_left_q``), proved equivalent
  ``split_left_q`` is clocked only through ``u_split_pos_cg``, which opens on
  ``split_load || split_step``, the two branches that assign ``split_left_d``, so the default is
  never captured while ``test_en_i`` is low. eqy compares the register's D input and does not
  take the clock gate as an enable, so the proof is a SymbiYosys miter with the clock free and
  the clock gates modelled as in silicon (``dv/formal/mutant_eq/c15.sby``): every output and
  every register of the two copies equal at every step, at body-controller (k-induction,
  complete). With ``test_en_i`` high (scan, not a functional mode, "Known issues") every gated
  register loads on each cycle and the fault would show; the proof holds ``test_en_i`` low.

Both proofs run in ``make formal`` and, for the two survivors, in ``make mutants``.

Runs
====

All runs on the RTL tree of the draw (the RTL is unchanged by the mutant work), on an 8-core
machine shared with other builds (load average about 15), so the times depend on the load.

* Baseline: every test of the table passed on the unmutated RTL (``dv/bin/run_tests`` with
  ``TEST_JOBS=2``: 16 passed, including ``wdma_cpl_page_bc``, found under ``dv/unit/wdma_bc``),
  ``dv/unit/core``, ``dv/unit/core_bc`` and ``dv/unit/core_macro`` again with the new
  lent-slot check (all passed; offers with 5 or more blocks pending: 289 of 3,800, 0 of 17,650
  and 145 of 2,121).
* First run (``MUTANT_JOBS=2 dv/mutants/run_mutants``), c14 then against ``dv/unit/core_bc`` and
  before the new check: 33 killed, 3 survived (c10, c14, c15), 2,519 s wall time.
* c14 in its copy against ``dv/unit/core`` with the new check: killed.
* ``MUTANT_JOBS=4 make mutants``, the table as committed: 34 killed, 0 survived, 2 waived
  (c10, c15); 737 s wall time (``make mutants``, 12 min 17 s; 34 min of CPU time).
* ``MUTANT_JOBS=2 make mutants`` on the RTL of this release (three old texts followed into the
  folded FIFO and spill register cells): 34 killed, 0 survived, 2 waived (c10, c15); 1,354 s
  wall time on a machine loaded by other runs. ``make check`` (CI) runs it: in ``bash .ci/run``
  on a clean clone, with nothing else running, 34 killed, 0 survived, 2 waived in 361 s
  (``MUTANT_JOBS=4``).

* ``MUTANT_JOBS=2 dv/mutants/run_mutants c10 c15`` with the equivalence proofs (RTL of this
  release, the machine loaded by a synthesis and proof runs): both baselines passed, both
  mutants survived their tests and were proved equivalent with their cover runs: ``0 killed, 0
  survived, 0 waived, 2 proved equivalent``, 1,011 s wall time (a first run printed the same
  two ``EQUIVALENT`` lines; its closing line was lost because the script was edited while it
  ran).

Not run: mcy; eqy (on the machine, not used for the reasons under "Survivors"); the whole
``make mutants`` with the equivalence rows (only c10 and c15 were run; the other 34 rows and the
script's kill path are unchanged); the rest of the test suite (the RTL is unchanged).
