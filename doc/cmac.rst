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
block and its ``hash_last`` flag, in three slices of 43 bits, section "Timing"), so one message
may hold any number of them: the formatter sends each message whole, at the read rate, and goes
on to the next message while the earlier ones chain, one block per AES latency each. Each slot's
blocks form a linked list: a link RAM holds the successor of each entry. The tail's link is
written in the cycle after the successor is appended (when the slot holds a block), from two
registers (the tail and the new entry); it is read when the entry is picked while it has a
successor (a count of 2 or more), and a read of the entry whose link is written in that same
cycle takes the value from the write register instead of the RAM. The head register takes the
link one cycle after the pick, when the slot has its block in flight and cannot be picked again.
The entries are handed out first in address order after reset (a counter), then from the free
FIFO (``jice_ram_fifo`` of ``PoolBlocks`` entries), into which every pick returns its head
entry: the block RAM has read that entry in the pick's cycle and its read register holds the
block for stage I, and the entry is written again at the earliest in the next cycle. The entry
the next block takes waits in the allocation register (the block RAM's write address and the
link's data), refilled in the cycle it is taken: from the counter, else from the free FIFO, else
(free FIFO empty) with the entry that this cycle's pick frees, which then passes the FIFO by; so
a returned entry can be taken in the next cycle, as from the FIFO's own bypass.

Input (``in_valid_i`` / ``in_ready_o``, one block per cycle). A ``hash_first`` block takes the
lowest free slot (writes the key RAM row and the job-tag table); any other block the slot of its
job tag. The block takes a pool entry and is appended to the slot's list. ``in_ready_o`` is set
when the allocation register holds an entry and, for a first block, a free slot exists and the
key RAM's write port is not taken by a zeroing; it depends on registers and on the item's
``hash_first``. Only a pool full of pending blocks stops the input: a message longer than the
pool (or messages whose pending blocks fill it) stops the look-aside stream until the chains
free entries, one per block issued.

Issue. A slot is ready when it is busy, has no block in flight and has a pending block. The
pick rule: the continuing slot first (its block leaves the AES and it has a pending block, so a
message continues without a gap), otherwise the ready slots in round robin. Stage R picks one
slot per cycle, when stage I is free or is taken in that cycle, and reads its key, its next block
and its chain value (the AES output itself for the slot whose block leaves in that cycle, C_0 =
0 for a first block). The slot and its head entry come from registers: stage P, in the cycle
before, applies the pick rule to the state that the slot registers take at its edge (this
cycle's block taken at the input, this cycle's pick, return and zeroing included) and loads the
choice into stage R's registers: the slot, whether it continues, and the head entry in five
copies (the read addresses of the three block RAM slices and of the link RAM, and the entry the
pick returns to the free FIFO). Two signals of stage P's cycle come late, from the AES
admission: the pick (through the AES input's ready) and the block taken at the input (through
the marker's admission); stage P forms the round robin's choice without them, for both outcomes
of the pick, and they select among the prepared results in front of stage R's registers (the
taken block's slot goes first when it precedes the round robin's choice). The continuing slot
depends on the AES:

* unrolled (fixed latency LA): a delay line of LA - 1 stages follows the chained requests
  that the AES takes (slot, and not a last block), so stage P knows the slot whose block leaves
  the AES in the next cycle; stage R picks it in the cycle its block leaves, with the AES output
  as the chain value (the fast path);
* iterative (latency from 4 Nr up to 4 Nmax, the loop's order): no return is known a cycle
  ahead; the continuing slot is the one whose block leaves the AES in stage P's cycle, its chain
  value is written to the chain RAM in that cycle, and stage R picks it and reads the chain RAM
  in the next.

Stage I holds the request: AES input C_(i-1) XOR M_i with the slot's key, meta {chain, slot,
last}. The admission takes it below the inline items and the lent AES slot, sharing with the
look-aside items in turn (the one that lost the last contention goes first). While the request
waits, stage R does not pick; stage P chooses again in every cycle, so stage R always holds the
choice of the rule on the registers of its own cycle, and the slots that leave the AES meanwhile
keep their chain value in the chain RAM and become ready.

AES output with the chain meta bit: not the last block: the output is C_i, written to the chain
RAM; the slot has no block in flight. The last block: C_n is the MAC, given to the tag unit on
``mac_valid_o`` with the job tag (no ready: the tag unit always takes it), and the slot is freed;
its key RAM row is zeroed in the next cycle, which the key RAM's write port gives to that
zeroing (a first block waits in that cycle); the slot is free after it.

Storage (``jice_ram_2p``, one write and one read port each; arrays over 4,096 bits map to the
register-file macros in the ASAP7 build; the pool RAMs set ``FewestMacros``, section
"Timing"):

===================  ===============================  =================  =====================
RAM                  Words x bits                     zonal-gateway      body-controller
===================  ===============================  =================  =====================
block RAM (pool)     3 slices, PoolBlocks x 43 each   3 x 2,048 x 43     3 x 512 x 43
link RAM             PoolBlocks x log2(PoolBlocks)    2,048 x 11         512 x 9
free FIFO (RAM)      PoolBlocks x log2(PoolBlocks)    2,048 x 11         512 x 9
key RAM              Slots x 258 (key and size)       24 x 258           6 x 258
chain RAM            Slots x 128                      24 x 128           6 x 128
===================  ===============================  =================  =====================

Macros in the ASAP7 build (``fakeregfile_128x64``, one column of rows per RAM): zonal-gateway 16
per block RAM slice (48), 16 for the link RAM and 16 for the free FIFO, 80 in all, and the key
RAM on 6 ``fakeregfile_32x46`` (the rule's count; ``make synth UNIT=core`` gives 80
``fakeregfile_128x64`` in the crypto core, all in this unit); body-controller 4 per slice (12), 4
and 4, the key and chain RAMs flops. The slices take as many macros as one grid of three
columns would.

Sizing (``jice_cmac_pkg``; the parameters ``Slots`` and ``PoolBlocks`` of ``jice_cmac_chain``
default to ``jice_cmac_slots(Cfg)`` and ``jice_cmac_pool_blocks(Cfg)``, the formal proofs set 2
and 4, their cover run 2 and 8; ``AesFixedLatency`` defaults to the unrolled AES's latency, and
to 0, no fixed latency, for the iterative AES). ``PoolBlocks`` = 256 per queue (``NumQueues`` x
256): a 4 KiB message on every queue at once (the eight-message target) fits whole, so the
formatter reaches the eighth message after about 2,048 read cycles rather than after the seven
before it have chained. The pool is the unit's largest storage (about 264,000 bits in the block
RAM at zonal-gateway, 66,000 at body-controller); the unit synthesizes to 26,184.7 um^2 at
zonal-gateway and 7,306.1 um^2 at body-controller, most of it the pool's macro grids (section
"Timing"). ``Slots``: a message of n blocks holds its slot for 1 + n (LA + 1) cycles (section
"Latency"). The targets need, at zonal-gateway (LA = 56): 16-byte messages at 10 cycles per
job, 58 / 10 = 6 slots; 64-byte messages at 16 cycles per job, 229 / 16 = 15 slots. ``Slots`` =
24 at zonal-gateway leaves room for the cycles a slot waits for the AES input under GCM and
inline traffic. Body-controller (iterative AES, four blocks in its loop): 6 slots, four messages
in the loop and two ready to follow.

Latency
=======

Zonal-gateway, unrolled AES of latency LA = 56, AES input free:

* first block taken at t: stage P chooses it at t (it is ready after that edge), stage R reads
  it at t + 1, stage I at t + 2, enters the AES at t + 2;
* each block leaves the AES at t_out; the next block of the slot, when it is pending, is picked
  in the same cycle (chosen by stage P at t_out - 1 from the delay line) and enters the AES at
  t_out + 1: LA + 1 = 57 cycles per block;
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
4 Nr cycles plus its wait for older blocks, so the cycle a block leaves is not known in the
cycle before. Stage R picks the slot in the cycle after its block leaves, and the next block is
requested two cycles after the previous one left, entering when the AES's ``in_ready`` allows
it: one message alone takes 4 Nr + 2 cycles per block (AES-256: 58, measured 58.000 by
``dv/unit/cmac_bc``), where a pick in the return cycle would take 4 Nr + 1; with the AES's loop
full of chained blocks the extra cycle is not seen (a freed loop slot comes back to the input
four cycles after it leaves).

Timing
======

Every macro of a grid is one more load on each address and data bit of the grid, a net that
synthesis leaves unbuffered before placement (ABC sees the macro pins as one output). So the pool
RAMs' wide pins come from registers, each driving one column of macros (16 at zonal-gateway, 4 at
body-controller) through the flop's output inverter:

* read side: stage R's head entry, chosen by stage P a cycle ahead (section "Microarchitecture",
  "Issue"), in five copies: the read addresses of the three block RAM slices and of the link RAM,
  and the free FIFO's input. The block RAM is split into three slices of 43 bits so that no
  address register drives more than one column; the slices take the macros of one grid of three
  columns. The copies are banks behind their own clock gates, which synthesis keeps apart (it
  merges identical flops on one clock). The key RAM's read address is stage R's slot register.
* write side: the block RAM's write address is the allocation register (a copy per slice); the
  link RAM's write address and data are the registers of the link written a cycle after its
  append.
* formed in the cycle of use, each with few macro pins: the row enables (a gate per row of
  macros, one macro pin each), from the pick, the block taken and the free FIFO's push, all late
  in the cycle through the AES admission; the block RAM's write data is the item input, a
  register in the formatter (16 macro pins per bit at zonal-gateway).

The pool RAMs keep the grid of fewest macros (``FewestMacros`` of ``jice_ram_2p`` and
``jice_ram_fifo``): fewer loads per bit than the grid of fewest bits (``fakeregfile_32x46``), and
less area.

Measured by ``make synth UNIT=core`` (the crypto core with this unit; slow corner, 2.0 ns core
clock, before placement, ideal clocks, port delays 30 % of the period), worst setup slack in ps:

==========================  ======================================  ============================
Paths                       zonal-gateway                           body-controller
==========================  ======================================  ============================
core, register to register  +248.5 (H-power table read)             +429.7 (AES round counter
                                                                    to the H-power table)
core, with port delays      +177.3 (in this unit, next line)        +132.6 (item input to the
                                                                    AES)
unit, with port delays      +177.3 (inline item input, admission,   not queried
                            pick, free FIFO write pointer)
unit, register to register  +596.5 (a slot's busy flag, in_ready,   +834.9 (AES round counter,
                            admission, pick, free FIFO pointer)     return, pending count)
pool RAM address and data   +1,291.8 to +1,309.9 (a flop and its    +1,648.8 to +1,692.6
                            INVx1 into 16 macro pins, 525 ps)
block RAM read enables      +332.0 (from the inline item input)     +640.6
==========================  ======================================  ============================

The whole engine on this RTL: ``make synth UNIT=top`` +203.9 ps and ``make synth UNIT=top
CONFIG=bc`` +405.5 ps register to register, the worst paths outside this unit (synthesis
document, "Results"); the unit there takes 26,197.0 and 7,311.6 um^2. Area of this unit in the
``make synth UNIT=core`` runs: 26,184.7 um^2 at zonal-gateway, 7,306.1 um^2 at body-controller, of which the block RAM
slices take 3 x 4,536.1 and 3 x 1,161.7 um^2 (macros and hold registers) and the link RAM's and
the free FIFO's grids 4,442.8 and 1,115.9 um^2 each.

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
* Pool credits: every entry is pending in a slot, in the free FIFO, in the allocation register
  or not yet handed out (``PoolCredits_A``); the free FIFO has room for every return and an
  entry for every take (``FreePushRoom_A``, ``FreePopValid_A``), and its count agrees with
  pushes minus pops (``FreeCount_A``); no pick of the slot whose head is reloaded from the link
  RAM (``HeadUpdNoPick_A``).
* Stage R, in every cycle: its address registers hold the head entry of its slot, never one
  reloaded from the link RAM in that cycle (``PickHead_A``, ``HeadNext_A``); a slot chosen by
  the round robin is the choice of the round robin on that cycle's registers, and stage R is
  empty only when no slot is ready (``PickRr_A``, ``PickNone_A``). Unrolled: the continuing slot
  is exactly the slot whose block leaves the AES in that cycle with a pending block
  (``PickFast_A``, ``PickFastSlot_A``), and the delay line names every chained block that is not
  a last one in the cycle before it leaves (``RetLead_A``, ``RetLeadBack_A``: the AES's fixed
  latency, as the unit relies on it). Iterative: the slot whose block left in the cycle before
  with a pending block is stage R's, and only it continues (``PickCont_A``,
  ``PickContBack_A``).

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
  least once, chain requests that lost the AES input, the pool's fast path (unrolled AES), a
  link read in the cycle the link is written and (body-controller) an entry handed out past the
  empty free FIFO each taken, ``busy_o`` low at the end, all assertions of the unit on.
* ``dv/unit/cmac_tag``: the tag unit's joins (GCM and CMAC entries in one job order, MACs out of
  order, a MAC arriving while its info waits, truncation to 1, 9, 12 and 16 bytes, a forged
  verify) and the job check (another job's tag, a LEN info on a CMAC entry, a CMAC info on a
  GCM entry: ST_JOB_ERR and a zero tag), with the assertions off for that phase only.
* ``dv/unit/core``: from its random sections on, 30 % of the look-aside jobs are CMAC jobs
  (generate and verify, MAC lengths 1 to 16, forged MACs, read errors), mixed with GCM jobs and
  inline frames, expected results from SP 800-38B written in that testbench.
* ``make formal``: ``dv/formal/cmac_chain`` at body-controller with ``Slots`` = 2, a pool of 4
  blocks, reset in the first cycle only, by k-induction with the wrapper's lemmas (a ghost
  record per pool entry: lists, free entries and the allocation register, jobs, last blocks,
  stage R): the request, block-count and MAC properties with the AES returning a slot that has
  a block in it at any time (the iterative AES), and all three at once with the AES returning
  every request 3 cycles after it was taken (``cmac_chain_fixed``: ``AesFixedLatency`` = 3, the
  delay line and the fast path, its lemma tying the AES's pipeline to the delay line); a cover
  run of each kind at a pool of 8 (see "What was run"). The concurrent forms of the proofs'
  properties are the unit's assertions, run by the unit tests above.

What was run
============

On this RTL (the registered pick of section "Microarchitecture", "Issue", and the pool of
section "Timing"), with ``dv/bin/run_test`` unless a make target is named:

* ``cmac_zgw`` (``dv/unit/cmac``, seed 71): passed, 3,354 jobs and the 12 appendix D MACs matched,
  every assertion of the unit on (among them ``PickRr_A``, ``PickFast_A`` and ``RetLead_A``:
  stage R held the pick rule's choice on its own cycle's registers in every cycle, the fast path
  included). Printed (the chaining unit alone, AES input free): one 4 KiB message alone 57.004
  cycles per block (LA + 1 = 57); eight 4 KiB messages interleaved in round robin 7.996 blocks
  per 57 cycles; eight sent whole one after the other, as the formatter sends them (the test
  requires at least 6.5), 7.125; 16-byte messages back to back 3.502 cycles per job; 64-byte
  AES-256 messages 10.170 cycles per job, all 24 slots busy; 19,691 picks in the cycle the
  block leaves the AES, 196 link reads served from the link being written (the test requires
  both). The same test on the RTL before the registered pick gave the same figures and job
  counts.
* ``cmac_bc`` (``dv/unit/cmac_bc``, seed 72): passed, 1,775 jobs and 8 appendix D MACs matched.
  One 4 KiB message alone 58.000 cycles per block (the iterative AES's 4 Nr + 2, section
  "Latency"); eight interleaved 3.864 blocks per 57 cycles (the iterative AES's four blocks in
  its loop are the limit); eight sent whole 3.618; 16-byte messages 12.662 cycles per job;
  64-byte AES-256 messages 56.057; 31 link reads served from the link being written, 2,452
  returned entries handed out past the empty free FIFO (the eight messages fill the pool of 512;
  the test requires both). On the RTL before the registered pick the same seed gave
  57.004, 3.831, 3.593, 12.623 and 56.057 (from the first figure on the cycles differ, and with
  them the random draws, here the mix of key sizes, of the later phases).
* ``make perf`` folder ``top_perf_next`` (zonal-gateway, 50-cycle reads):
  ``cmac16_mac4_key_change_cycles_per_job`` 5.884 (target 10, met),
  ``cmac64_aes256_key_change_cycles_per_job`` 9.937 (target 16, met),
  ``cmac_4k_alone_blocks_per_aes_latency`` 0.988 blocks per 57 cycles (INFO: one block per AES
  latency, the window from the doorbell to the completion record) and
  ``cmac_4k_x8_blocks_per_aes_latency`` 6.957 (target 8, missed: listed in the known issues);
  ``inline_xpn_first_beat_latency`` 72 (met). The test ends KNOWN-FAIL on that one MISSED line.
* ``top_perf_next_bc`` (body-controller, INFO lines): 23.549 cycles per 16-byte job, 80.020 per
  64-byte AES-256 job, one 4 KiB message 0.971 blocks per 57 cycles, two 4 KiB messages on the
  two queues 1.871; passed. On the RTL before the registered pick: 23.549, 81.686, 0.987 and
  1.901.
* ``top_cmac_random`` (zonal-gateway, seed 33): passed: 151 CMAC and 201 GCM jobs, 28 with bus
  errors, 9 key installs under traffic, 6 flush rounds, every job matched the reference model,
  engine idle at the end; longest wait of a queue for its next completion 14,528 cycles (the
  watchdog's limit 43,947), longest gap without a write burst while a job was held 8,960
  cycles; 102,229 core cycles. Its log matches line for line that of the RTL before the
  registered pick.
* ``top_cmac_random_bc`` (body-controller, seed 34): passed: 167 CMAC and 175 GCM jobs, 44 with
  bus errors, 40 key installs, 6 flush rounds, every job matched, engine idle at the end;
  longest wait of a queue 14,848 cycles (limit 43,947), longest gap without a write burst 9,472;
  248,874 core cycles.
* ``top_cmac_vectors`` (zonal-gateway): passed, 328 passed, 0 failed: the cryptography package's
  CMAC vectors (305, the two 65,535-byte cases skipped by ``+cmac_max_message=9216``) and the
  directed cases; 126,799 core cycles.
* ``top_cmac_vectors_bc``: passed, 231 passed, 0 failed (101 cases skipped: AES-192, not built
  at body-controller), the two 65,535-byte cases among them; 855,279 core cycles.
* ``dv/formal/run_formal cmac_chain_slot cmac_chain_count cmac_chain_mac cmac_chain_cover
  cmac_chain_fixed cmac_chain_fixed_cover``: four proved by k-induction (7, 6, 7 and 8 s), both
  cover files reached all their cover points (11 and 17 s), among them a link read in the cycle
  the link is written, an entry handed out past the empty free FIFO while a block waits, and,
  at the fixed latency, a pick in the cycle the slot's block leaves the AES with a successor to
  read. On this RTL at a pool
  of 8 blocks the request and block-count proofs were not decided in 1,200 s (the limit of
  ``make formal``) by abc pdr without the lemmas, nor in 900 s with them (abc pdr, k-induction).
  Two faults planted in copies of the unit (the delay line one stage short; stage R's choice
  taken as if no pick happened) fail ``cmac_chain_fixed``: a base-case trace at step 1, and a
  bounded check at step 7.
* ``core_zgw``, ``core_bc`` (the crypto core's unit tests, CMAC jobs among their random
  sections), ``core_macro`` (the crypto core on the ASAP7 macro and clock-gate models, so the
  pool's slices, link RAM and free FIFO on the ``fakeregfile_128x64`` grid models) and
  ``cmac_tag``: passed.
* ``make synth UNIT=core`` and ``make synth UNIT=core CONFIG=bc``: passed, section "Timing".
* ``make lint``: clean.

Not run on this RTL: ``make synth UNIT=top`` (either configuration) and ``make gatesim``,
``make perf`` as a whole (only its CMAC and XPN folders), ``make coverage``, ``make mutants``,
``core_share`` and ``core_share_bc``, the other top-level tests.
