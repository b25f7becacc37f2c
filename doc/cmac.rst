==========================================
AES-CMAC chaining unit (``rtl/cmac``)
==========================================

``jice_cmac_chain`` sits beside the AES pipeline of the crypto core. It takes the CMAC message
blocks of the look-aside item stream, keeps many messages in flight at once and feeds the AES
with their blocks, so that the serial CBC-MAC of one message does not leave the pipeline empty.
The MAC of each message goes to the job's entry of the look-aside tag unit (``jice_tag``), which
truncates it and, for a verify job, compares it in constant time, as it does for a GCM tag.

Reference: NIST SP 800-38B, "Recommendation for Block Cipher Modes of Operation: The CMAC Mode
for Authentication", sections 6.1 (subkeys K1 and K2 from L = E(K, 0^128)), 6.2 (MAC generation:
C_i = E(K, C_(i-1) XOR M_i), C_0 = 0, T = MSB_Tlen(C_n)) and 6.3 (verification).

Modules, one per file, listed in ``rtl/cmac/cmac.f``:

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``jice_cmac_pkg``      slot count and block buffer depth from the configuration, AES meta layout
``jice_cmac_chain``    slots, block buffer, key and chain RAMs, issue stage, MAC output
=====================  ===========================================================================

Item contract (formatter to crypto core)
========================================

A CMAC job is a sequence of ``ITEM_CMAC`` items on the look-aside item stream, one per message
block, in block order (block order: byte 0 at bits [127:120]):

* The formatter applies the subkeys (SP 800-38B, section 6.2, steps 3 and 4): the last block of
  a message is already XORed with K1 when it is complete, or padded with 10* and XORed with K2
  when it is partial; an empty message is one such padded block. The chaining unit computes only
  C_i = E(K, C_(i-1) XOR M_i) with C_0 = 0.
* ``hash_first`` marks the first block of the message, ``hash_last`` its last block. ``job_last``
  is on the job's last item: the last block for a generate job (``dir`` 0); for a verify job
  (``dir`` 1) the expected MAC follows as one ``ITEM_TAG`` item (``data`` the expected MAC in
  block order, ``job_last`` set), as for a GCM decryption. A one-block generate message has
  ``hash_first``, ``hash_last`` and ``job_last`` on its one item.
* ``job`` is the job tag, ``tag_len`` the MAC length (1 to 16 bytes), ``dir`` the direction and
  ``status`` the job's status so far (a read error on a message word keeps the item sequence and
  sets the status; the result then carries that status). ``aes_op.key`` and ``aes_op.key_size``
  carry the job's key on every ``ITEM_CMAC`` item; ``aes_op.ctr`` is ignored.
* A CMAC job has no J0, AAD, TEXT or LEN items and pushes no H-power set (``hpow``). A job whose
  status is decided before the crypto (malformed descriptor, no key, policy) sends one
  ``ITEM_END``, as a GCM job does.
* Order: jobs enter in job order. The blocks of one message are in block order. Blocks of
  different CMAC messages may interleave (the unit finds a message's slot by its job tag), with
  two rules that keep the results in job order: the first blocks (``hash_first``) of the jobs
  come in job order, and so do their ``job_last`` items, relative to each other and to the GCM
  jobs' items. A formatter that sends each job's items back to back satisfies both. A formatter
  that interleaves keeps at most ``Slots`` messages open at once (from the first block offered to
  the last block taken): a first block waits for a free slot, and while it waits the blocks of
  the open messages behind it cannot be offered, so a message more than the slots would stop
  the stream until a slot frees, and with every slot held by an open message, forever.

The job result is the usual ``jice_jres_t``: ``tag`` the MAC cut to ``tag_len`` bytes in bus
order with the bytes past ``tag_len`` zero (generate, ST_OK), ST_OK or ST_AUTH_FAIL for verify
(zero tag), or the item's error status; results leave in job order with the GCM jobs, so the
completions stay in ring order per queue.

Data flow in the crypto core
============================

::

  item (formatter) --+-- ITEM_CMAC ------------> jice_cmac_chain: slot by job tag, block RAM
                     |    (hash_first or             |  key RAM, chain RAM, issue stage
                     |     job_last: also a          v
                     |     marker, same cycle)   chain request --+
                     +-- other items, markers -> admission ------+--> AES (meta: chain, slot)
                                                                  |
         AES output, meta chain: --> jice_cmac_chain (next block of the slot, or the MAC)
         AES output, item: --> delay FIFO head: marker ITEM_CMAC hash_first -> tag entry
                               (E(K,J0) = 0, CMAC, job tag); job_last -> job info FIFO
         MAC (job tag) --> tag unit entry of that job tag --> join with the job info in order

Markers. A CMAC item with ``hash_first`` or ``job_last`` is taken by the chaining unit and, in
the same cycle, by the AES admission as an inactive look-aside item (no cipher). Leaving the AES
in item order, the ``hash_first`` marker allocates the job's tag-unit entry with E(K,J0) = 0
and the job tag, and the ``job_last`` marker pushes the job info, exactly where the J0 and the
LEN item of a GCM job would be. The formatter's item is taken only when both sides take it
(joint handshake), so the entry always exists before the MAC arrives: the marker enters the AES
before the message's first block, and the AES keeps the order. A middle block is taken by the
chaining unit alone. A one-block generate job costs two AES slots (marker and block), a
four-block job six.

The MAC goes into the entry whose job tag it carries (a compare over the tag unit's entries,
which are flops); the GCM hashes still go, in order, to the oldest GCM entry without a hash.
The join takes the head entry in job order when its hash or MAC is in.

Microarchitecture
=================

Slots. The unit holds ``Slots`` messages at once. A slot holds the job tag, the key (key RAM),
the chain value C_i (chain RAM), its pending blocks (a list in the block pool, below) and the
control state: busy, the block in flight, the count of pending blocks, the list's head and tail
entries, whether the chain value is still C_0. A table indexed by job tag gives the slot of each
message in progress.

Block pool. The pending blocks of all slots share one block RAM of ``PoolBlocks`` entries (the
block and its ``hash_last`` flag), so one message may hold any number of them: the formatter
sends each message whole, at the read rate, and goes on to the next message while the earlier
ones chain, one block per AES latency each. Each slot's blocks form a linked list: a link RAM
holds the successor of each entry, written when the successor is appended at the tail (the
tail's link, when the slot holds a block), read when the entry is picked while it has a
successor (a count of 2 or more, so the entry's link is never the one written in that cycle);
the head register takes the link one cycle after the pick, when the slot has its block in
flight and cannot be picked again. The entries are handed out first in address order after
reset (a counter), then from the free FIFO (``jice_ram_fifo`` of ``PoolBlocks`` entries), into
which every pick returns its head entry: the block RAM has read that entry in the pick's cycle
and its read register holds the block for stage I, and the entry is written again at the
earliest in the next cycle.

Input (``in_valid_i`` / ``in_ready_o``, one block per cycle). A ``hash_first`` block takes the
lowest free slot (writes the key RAM row and the job-tag table); any other block the slot of its
job tag. The block takes a pool entry and is appended to the slot's list. ``in_ready_o`` is set
when a pool entry is free and, for a first block, a free slot exists and the key RAM's write
port is not taken by a zeroing; it depends on registers and on the item's ``hash_first``. Only
a pool full of pending blocks stops the input: a message longer than the pool (or messages
whose pending blocks fill it) stops the look-aside stream until the chains free entries, one
per block issued.

Issue. A slot is ready when it is busy, has no block in flight and has a pending block. Stage R
picks one slot per cycle (the slot whose block leaves the AES in this cycle first, so a message
continues without a gap; otherwise the ready slots in round robin) and reads its key, its next
block and its chain value (the AES output itself for the slot just leaving, C_0 = 0 for a first
block). Stage I holds the request: AES input C_(i-1) XOR M_i with the slot's key, meta {chain,
slot, last}. The admission takes it below the inline items and the lent AES slot, sharing
with the look-aside items in turn (the one that lost the last contention goes first); while
the request waits, stage R stops and the slots that leave the AES meanwhile keep their chain
value in the chain RAM and become ready.

AES output with the chain meta bit: not the last block: the output is C_i, written to the chain
RAM; the slot has no block in flight. The last block: C_n is the MAC, given to the tag unit on
``mac_valid_o`` with the job tag (no ready: the tag unit always takes it), and the slot is freed;
its key RAM row is zeroed in the next cycle, which the key RAM's write port gives to that
zeroing (a first block waits in that cycle); the slot is free after it.

Storage (``jice_ram_2p``, one write and one read port each; arrays over 4,096 bits map to the
register-file macros in the ASAP7 build; the three pool RAMs set ``FewestMacros``, section
"Timing"):

===================  ===============================  =================  =====================
RAM                  Words x bits                     zonal-gateway      body-controller
===================  ===============================  =================  =====================
block RAM (pool)     PoolBlocks x 129                 2,048 x 129        512 x 129
link RAM             PoolBlocks x log2(PoolBlocks)    2,048 x 11         512 x 9
free FIFO (RAM)      PoolBlocks x log2(PoolBlocks)    2,048 x 11         512 x 9
key RAM              Slots x 258 (key and size)       24 x 258           6 x 258
chain RAM            Slots x 128                      24 x 128           6 x 128
===================  ===============================  =================  =====================

Macros in the ASAP7 build: at body-controller the block RAM is 12 ``fakeregfile_128x64`` (4 rows
of 3), the link RAM and the free FIFO 4 each, the key and chain RAMs flops (as synthesized,
section "Timing"). At zonal-gateway the wrapper's rule gives 48, 16 and 16
``fakeregfile_128x64`` and 6 ``fakeregfile_32x46`` for the key RAM (counted from the rule, not
elaborated or synthesized).

Sizing (``jice_cmac_pkg``; the parameters ``Slots`` and ``PoolBlocks`` of ``jice_cmac_chain``
default to ``jice_cmac_slots(Cfg)`` and ``jice_cmac_pool_blocks(Cfg)``, the formal proof sets 2
and 8). ``PoolBlocks`` = 256 per queue (``NumQueues`` x 256): a 4 KiB message on every queue at
once (the eight-message target) fits whole, so the formatter reaches the eighth message after
about 2,048 read cycles rather than after the seven before it have chained. The pool is the
unit's largest storage (about 264,000 bits in the block RAM at zonal-gateway, 66,000 at
body-controller); at body-controller the unit synthesizes to 7,290.6 um^2, of which the block
RAM's macro grid (macros and hold register) takes 3,482.3, the link RAM's and the free FIFO's
1,115.9 each (section "Timing"; zonal-gateway not synthesized). ``Slots``: a message of n blocks holds its slot for
1 + n (LA + 1) cycles (section "Latency"). The targets need, at zonal-gateway (LA = 56):
16-byte messages at 10 cycles per job, 58 / 10 = 6 slots; 64-byte messages at 16 cycles per job, 229 / 16 = 15
slots. ``Slots`` = 24 at zonal-gateway leaves room for the cycles a slot waits for the AES input
under GCM and inline traffic. Body-controller (iterative AES, four blocks in its loop): 6 slots,
four messages in the loop and two ready to follow.

Latency
=======

Zonal-gateway, unrolled AES of latency LA = 56, AES input free:

* first block taken at t: ready at t + 1 (R), stage I at t + 2, enters the AES at t + 2;
* each block leaves the AES at t_out; the next block of the slot, when it is pending, is picked
  in the same cycle and enters the AES at t_out + 1: LA + 1 = 57 cycles per block;
* MAC of an n-block message: ``mac_valid_o`` at t + 1 + 57 n; the tag unit writes it into the
  entry at the next edge and joins it with the job info when that is at the head.

One message alone: one block per LA + 1 = 57 cycles. Several messages: one block per slot per
57 cycles, up to one block per cycle. The formatter sends each message whole at the read rate
(at most one block per cycle), so eight 4 KiB messages start about 256 cycles apart and the
last one starts about 1,800 cycles after the first: eight blocks per 57 cycles are reached only
while all eight chain, and the whole run of 2,048 blocks gives at most about 2,048 x 57 /
(1,800 + 256 x 57) = 7.1 blocks per 57 cycles. Eight in full needs the blocks of the eight
messages read interleaved (the formatter's read requests and item generator keeping several
CMAC jobs open), which is not built (``doc/known-issues.rst``).

Body-controller: the iterative AES takes a block when its loop has a free slot; a block takes
4 Nr cycles plus its wait, so a slot's next block follows its previous one after the AES's
``in_ready`` allows it.

Timing
======

The path of the unit that settles last runs from the AES's output valid (at body-controller the
iterative AES's retire test, from the round counter of its fourth stage) through ``ret_cont``
(the returning slot continues) to the picked head entry ``pick_head``, which is the read address
of the block RAM and of the link RAM and the input of the free FIFO, in the same cycle: the fast
path picks the returning slot in its return cycle, so that a message's next block enters the AES
one cycle after the previous one leaves it (section "Latency"). Two measures keep it short:

* The head entry and the count test (two or more pending blocks: read the link RAM) are formed
  for both candidates, the returning slot and the round-robin slot, from registers alone;
  ``ret_cont`` selects only the results.
* The three pool RAMs take the macro grid of fewest macros (``FewestMacros`` of ``jice_ram_2p``
  and ``jice_ram_fifo``) rather than that of fewest bits. Each macro of a grid is one more load
  on every address bit, and synthesis does not buffer a net into macro pins (ABC sees it as one
  output): on the grids of fewest bits (``fakeregfile_32x46``: 48 for the block RAM, 16 each for
  the link RAM and the free FIFO at body-controller) the head entry's bits had 80 macro pins and
  the free FIFO's output stage as loads. The grids of fewest macros are also smaller here
  (body-controller: 5,714.1 um^2 for the three grids, macros and hold registers, against
  7,086.7 um^2).

``make synth UNIT=top CONFIG=bc`` (slow corner, 2.0 ns core clock, before placement, ideal
clocks): the chaining unit's worst setup path is this one, +616.5 ps: 404 ps from the AES's
round counter to the unit's port, 222 ps of pick logic, 657 ps in the NAND2x1 that drives the
20 macro pins of one address bit (100 fF), 50 ps of macro setup; the whole engine's worst
register-to-register path, +405.0 ps, lies in the context store. With the grids of fewest bits
the same path was -546.2 ps (1,317 ps in an AO21x2 driving 81 loads). At zonal-gateway the
pool has four times the entries: 48 + 16 + 16 = 80 macro pins per address bit on the grids of
fewest macros, the load that failed at body-controller, behind the unrolled AES's registered
output valid: ``make synth UNIT=top`` gives -2,124.2 ps on it (2,604 ps in one AND4x1 of 81
loads after 778 ps of logic from the slot counts; ``known-issues.rst``). A pool address from a
register, or a buffer tree that the flow builds only at placement, is needed there.

Handshakes and assertions
=========================

* ``in_valid_i`` / ``in_ready_o``: held item and key while not taken (``InStable_A``); only
  ``ITEM_CMAC`` items; a first block never names a job tag that is in progress, a later block
  always one that is (``InFirstFree_A``, ``InJobLive_A``).
* ``aes_valid_o`` / ``aes_ready_i``: the request holds while not taken (``AesStable_A``).
* AES return: a chain output names a slot with a block in flight (``RetInFlight_A``).
* Slot bookkeeping: pending count within ``PoolBlocks`` (``PendRange_A``), a pick only of a
  slot with a pending block (``PickPending_A``, ``PickReady_A``), at most one block in flight
  per slot, a free slot holds nothing (``FreeEmpty_A``), the blocks in flight counted two ways
  agree (``InFlightCount_A``), a MAC names a live message of its slot (``MacLive_A``), a zeroed
  key row belongs to an idle slot (``ScrubIdle_A``).
* Pool credits: every entry is pending in a slot, in the free FIFO or not yet handed out
  (``PoolCredits_A``); the free FIFO has room for every return and an entry for every take
  (``FreePushRoom_A``, ``FreePopValid_A``), and its count agrees with pushes minus pops
  (``FreeCount_A``); no pick of the slot whose head is reloaded from the link RAM
  (``HeadUpdNoPick_A``).

Key material
============

The key RAM row of a slot holds the job's key from its first block until the slot is freed;
then it is zeroed in the next cycle, before the slot is free, so a free slot holds no key. The
block pool and the chain RAM hold message blocks and chain values and are not cleared. The
pool entry of a message's last block holds M_n XOR K1 (or the padded block XOR K2), from which
the subkey, and from it L = E(K, 0^128), the H of the context, follow for anyone who knows the
message; such an entry stays in the pool after the key's zeroize (``doc/known-issues.rst``).
``key_purge_i`` is not connected to the unit.

Verification
============

* ``dv/unit/cmac`` (zonal-gateway) and ``dv/unit/cmac_bc`` (body-controller): the chaining unit
  with the AES pipeline of the configuration; the testbench is formatter and AES admission.
  SP 800-38B (sections 6.1 and 6.2) is written in the testbench from the standard, with the
  reference model's AES; the appendix D examples (AES-128, -192 where built, -256; 0, 16, 40
  and 64 bytes) are typed in and checked both against the testbench's algorithm and against
  the unit. Random jobs: every built key size, empty, one-block, partial and long messages (up
  to 1,000 bytes), messages back to back and interleaved (up to ``Slots`` open), filler slots
  that take the AES input ahead of the chain at 0, 30 and 80 % of the cycles, gaps. Checked:
  every MAC by job tag against the testbench's CMAC, one MAC per message, every slot busy at
  least once, chain requests that lost the AES input, ``busy_o`` low at the end, all assertions
  of the unit on.
* ``dv/unit/cmac_tag``: the tag unit's joins (GCM and CMAC entries in one job order, MACs out of
  order, a MAC arriving while its info waits, truncation to 1, 9, 12 and 16 bytes, a forged
  verify) and the job check (another job's tag, a LEN info on a CMAC entry, a CMAC info on a
  GCM entry: ST_JOB_ERR and a zero tag), with the assertions off for that phase only.
* ``dv/unit/core``: from its random sections on, 30 % of the look-aside jobs are CMAC jobs
  (generate and verify, MAC lengths 1 to 16, forged MACs, read errors), mixed with GCM jobs and
  inline frames, expected results from SP 800-38B written in that testbench.
* ``make formal``: ``dv/formal/cmac_chain`` at body-controller with ``Slots`` = 2, reset in the
  first cycle only (see "What was run"). The concurrent forms of its properties are the
  unit's assertions, run by the unit tests above.

What was run
============

On the RTL before the timing change of section "Timing" (the block pool of section
"Microarchitecture"), with ``dv/bin/run_test`` unless a make target is named:

* ``cmac_zgw`` and ``cmac_bc`` (``dv/unit/cmac``, ``dv/unit/cmac_bc``): passed, every MAC
  matched (zonal-gateway 3,346 jobs and 12 appendix D MACs, body-controller 1,767 jobs and 8).
  Printed by the unit test (the chaining unit alone, AES input free): one 4 KiB message alone
  57.004 cycles per block at both configurations (LA + 1 = 57); eight 4 KiB messages interleaved
  in round robin 7.996 blocks per 57 cycles at zonal-gateway, 3.831 at body-controller (the
  iterative AES's four blocks in its loop are the limit); 16-byte messages back to back 3.502
  and 12.675 cycles per job; 64-byte AES-256 messages 10.170 and 56.057 cycles per job, all
  slots busy. Eight 4 KiB messages sent whole one after the other, as the formatter sends
  them (zonal-gateway; the test requires at least 6.5): 7.125 blocks per 57 cycles, the pool's
  figure (each message starts when its first block is in, 256 cycles after the one before).
* ``make perf`` folder ``top_perf_next`` (zonal-gateway, 50-cycle reads; on this RTL before a
  whitespace-only edit of ``jice_cmac_chain.sv``): ``cmac16_mac4_key_change_cycles_per_job``
  5.884 (target 10, met), ``cmac64_aes256_key_change_cycles_per_job`` 9.937 (target 16, met),
  ``cmac_4k_alone_blocks_per_aes_latency`` 0.988 blocks per 57 cycles (INFO: one block per
  AES latency, the window from the doorbell to the completion record), and
  ``cmac_4k_x8_blocks_per_aes_latency`` 6.957 (target 8, missed: listed,
  ``doc/known-issues.rst``); ``inline_xpn_first_beat_latency`` 72 (met) in the same run. The
  test ends KNOWN-FAIL on that one MISSED line.
* ``top_cmac_random`` (zonal-gateway, seed 33): passed: 167 CMAC and 181 GCM jobs, 31 with bus
  errors, 15 key installs under traffic, 6 flush rounds, every job matched the reference model,
  engine idle at the end. Longest wait of a queue for its next completion 15,168 cycles (the
  watchdog's limit 43,947), longest gap without a write burst while the formatter held a job
  8,064 cycles; the run took 247,728 ns of simulated time. On the RTL before the block pool the
  same seed took 687,378 ns, its longest gap without a write burst was 13,360 cycles (one
  4 KiB message chaining while the item stream stood), and the software's own wait on queue 0
  failed ("no completion within 20000 APB cycles"): the stall of the known problem, whose cause
  was each CMAC message of more than four blocks holding the formatter's item stream for its
  whole chain (one block per 57 cycles) while every queue's jobs waited behind it. The new
  per-queue watchdog was not run on that RTL.
* ``top_cmac_random_bc`` (body-controller, seed 34): passed: 184 CMAC and 151 GCM jobs, 38 with
  bus errors, 42 key installs, 6 flush rounds, every job matched, engine idle at the end;
  longest wait of a queue 12,352 cycles (limit 43,947), longest gap without a write burst
  10,048; 432,228 ns of simulated time (737,888 ns on the RTL before the pool).
* ``top_cmac_vectors_bc``: passed: 204 vectors of the cryptography package's CMAC matched (101
  AES-192 vectors skipped, not built at body-controller) and the directed malformed-descriptor
  cases.
* ``top_perf_next_bc`` (body-controller, INFO lines): 23.549 cycles per 16-byte job, 81.686 per
  64-byte AES-256 job, one 4 KiB message 0.987 blocks per 57 cycles, two 4 KiB messages on
  the two queues 1.901; passed.
* ``top_cmac_vectors`` (zonal-gateway): passed: all 305 vectors of the cryptography package's
  CMAC (every key size, messages of 0 to 65,535 bytes, every MAC length, forged MACs) and the
  directed cases, 330 checks; its first run was stopped by the wall-clock limit of 900 s on the
  loaded machine, the rerun took 1,085 s (the folder's limit is now 1,800 s). Since then the
  zonal-gateway run skips the two 65,535-byte cases (``+cmac_max_message=9216``), which
  ``top_cmac_vectors_bc`` runs (test plan).
* ``core_zgw`` and ``core_bc`` (the crypto core's unit tests, CMAC jobs among their random
  sections): passed.
* ``core_macro`` (the crypto core's unit test with the ASAP7 macro and clock-gate models, so the
  pool, link RAM and free FIFO on the register-file macro models): passed. On the RTL before the pool, the full run of every test gave
  ``top_cmac_vectors_bc`` passed and ``top_cmac_random_bc`` with every job matched but one
  error, the idle probe missing from its build (now in its file list).
* ``make lint`` and ``make elab``: clean.
* ``make formal`` files, each run alone with a 1,500 s bound (``sby`` in the build folder, not
  through ``make formal``): ``cmac_chain_slot`` (AesSlot_A, AesHold_A) proved by abc pdr in
  7 s. ``cmac_chain_count`` (Blocks_A) and ``cmac_chain_mac`` (MacLive_A) prove with inductive
  lemmas in their wrappers: the block count by abc pdr at a pool of 8 (17 s of CPU time), the
  MAC property by 3-step k-induction at a pool of 4, the smallest the unit allows (8 s); at a
  pool of 8 its induction step was not decided in 10 minutes (``formal.rst``).

After the timing change (the pick's head candidates and the pool RAMs' macro grids):

* Equivalence of the unit before and after the change, flop mapping (Yosys ``read_slang``,
  ``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``; not a make target) at
  body-controller with ``Slots`` = 6 and ``PoolBlocks`` = 16: all 24,176 ``$equiv`` cells
  proved. Outside the ASAP7 build the unit is cycle for cycle the one measured above.
* ``cmac_zgw`` and ``cmac_bc``: passed, every MAC matched (zonal-gateway 3,354 jobs and 12
  appendix D MACs, body-controller 1,775 jobs and 8), with the figures above except, at
  body-controller, the 16-byte figure: 12.623 cycles per job (the list above gives 3,346 and
  1,767 jobs and 12.675 cycles, measured on an earlier commit; with the unit proved equivalent
  the difference lies in other files changed since, not traced).
* ``core_macro``: passed (the pool's three RAMs on the ``fakeregfile_128x64`` grid models).
* ``dv/formal/run_formal cmac_chain_slot cmac_chain_count cmac_chain_mac cmac_chain_cover``:
  three proved (3, 26 and 9 s), the cover file reached all its cover points (10 s).
* ``top_perf_next``: the same figures as above, ``cmac16_mac4_key_change_cycles_per_job`` 5.884
  (met), ``cmac64_aes256_key_change_cycles_per_job`` 9.937 (met),
  ``cmac_4k_alone_blocks_per_aes_latency`` 0.988 (INFO), ``cmac_4k_x8_blocks_per_aes_latency``
  6.957 (target 8, missed: the listed known failure), ``inline_xpn_first_beat_latency`` 72
  (met); KNOWN-FAIL on that one MISSED line.
* ``make lint``: clean.
* ``make synth UNIT=top CONFIG=bc``: section "Timing".

Not run after the timing change: ``top_cmac_random``, ``top_cmac_random_bc``,
``top_cmac_vectors_bc``, ``top_perf_next_bc``, ``core_zgw``, ``core_bc``, ``core_share`` and
``core_share_bc``, and a wrapper test (``dv/unit/ram_asap7``) of a grid with ``FewestMacros``.
Not run at all: ``make perf`` as a whole (only its CMAC and XPN folders ``top_perf_next`` and
``top_perf_next_bc``), ``make coverage``, ``make mutants``, synthesis of the unit alone and of
the zonal-gateway engine with the block pool (its area and timing there are not measured).
