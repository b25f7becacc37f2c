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
the chain value C_i (chain RAM), up to ``SlotBlocks`` pending blocks (block RAM, one region
per slot, with the ``hash_last`` flag) and the control state: busy, the block in flight, the
count of pending blocks, the region pointers, whether the chain value is still C_0. A table
indexed by job tag gives the slot of each message in progress.

Input (``in_valid_i`` / ``in_ready_o``, one block per cycle). A ``hash_first`` block takes the
lowest free slot (writes the key RAM row and the job-tag table); any other block the slot of its
job tag. The block is written into the slot's region. ``in_ready_o`` is set when a free slot
exists (for a first block) or the job's region has room; it depends on registers and on the
item's ``hash_first`` and ``job``. A message longer than ``SlotBlocks`` blocks stops the input
while its region is full: a long message alone stops the look-aside stream behind it for its
whole length (one block per AES latency, section "Latency").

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
register-file macros in the ASAP7 build):

===================  ===============================  =================  =====================
RAM                  Words x bits                     zonal-gateway      body-controller
===================  ===============================  =================  =====================
block RAM            Slots x SlotBlocks x 129         96 x 129           24 x 129
key RAM              Slots x 258 (key and size)       24 x 258           6 x 258
chain RAM            Slots x 128                      24 x 128           6 x 128
===================  ===============================  =================  =====================

Sizing (``jice_cmac_pkg``; the parameter ``Slots`` of ``jice_cmac_chain`` defaults to
``jice_cmac_slots(Cfg)``, the formal proof sets 2). ``SlotBlocks`` = 4: a 64-byte message fits its region whole, so the
formatter never waits on it. ``Slots``: a message of n blocks holds its slot for 1 + n (LA + 1)
cycles (section "Latency"). The targets need, at zonal-gateway (LA = 56): 16-byte messages at
10 cycles per job, 58 / 10 = 6 slots; 64-byte messages at 16 cycles per job, 229 / 16 = 15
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

One message alone: one block per LA + 1 = 57 cycles. Eight messages whose blocks the formatter
interleaves: up to eight blocks per 57 cycles (one per slot per block time), limited by the
input rate and by ``SlotBlocks`` per slot. With each job's items back to back (the formatter as
it is), eight 4 KiB messages run one at a time: the input stops on the full region of the
message in progress; the target of eight blocks per AES latency needs the formatter to
interleave the blocks of up to eight messages (for example round robin over the queues'
CMAC jobs, one block each, with first blocks and ``job_last`` items kept in job order).

Body-controller: the iterative AES takes a block when its loop has a free slot; a block takes
4 Nr cycles plus its wait, so a slot's next block follows its previous one after the AES's
``in_ready`` allows it.

Handshakes and assertions
=========================

* ``in_valid_i`` / ``in_ready_o``: held item and key while not taken (``InStable_A``); only
  ``ITEM_CMAC`` items; a first block never names a job tag that is in progress, a later block
  always one that is (``InFirstFree_A``, ``InJobLive_A``).
* ``aes_valid_o`` / ``aes_ready_i``: the request holds while not taken (``AesStable_A``).
* AES return: a chain output names a slot with a block in flight (``RetInFlight_A``).
* Slot bookkeeping: pending count within ``SlotBlocks`` (``PendRange_A``), at most one block in
  flight per slot, a free slot holds nothing (``FreeEmpty_A``), the blocks in flight counted
  two ways agree (``InFlightCount_A``).

Key material
============

The key RAM row of a slot holds the job's key from its first block until the slot is freed;
then it is zeroed in the next cycle, before the slot is free, so a free slot holds no key. The block RAM and the chain RAM
hold message blocks and chain values (not key material) and are not cleared. ``key_purge_i`` is
not needed: no free slot holds a key.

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

``dv/bin/run_test`` (figures printed by the unit test, not by ``make perf``; the crypto core
adds a marker slot per job and the formatter sets the engine's rate, which ``make perf`` would
measure once the formatter issues CMAC jobs):

* ``cmac_zgw``: passed (on the testbench before its last two driver fixes: a driver that
  waits for a free job tag offers nothing, transfers counted as the design sees them; not rerun
  after them). One 4 KiB message alone 57.004 cycles per block (LA + 1 = 57); eight 4 KiB
  messages interleaved in round robin 7.996 blocks per 57 cycles (target 8); 16-byte messages
  back to back 3.502 cycles per job (target 10 for the engine); 64-byte AES-256 messages back
  to back 10.170 cycles per job (target 16 for the engine), all 24 slots busy; 3,346 jobs, 12
  appendix D MACs.
* ``cmac_bc``: the measurement phase completed with every MAC correct (INFO, iterative AES with
  four blocks in its loop): one 4 KiB message alone 57.004 cycles per block, eight 4 KiB
  messages interleaved 3.529 blocks per 57 cycles (16.150 cycles per block: the loop's four
  blocks are the limit), 16-byte messages 12.602 cycles per job, 64-byte AES-256 messages
  56.057 cycles per job. Its random phases failed on the testbench driver faults named above;
  the rerun with the fixes had not finished when this was written (not a pass).
* ``cmac_tag``: all 10 results matched (the ST_JOB_ERR cases included), but the test failed on
  its own expected result count (13 typed for 10 joins); corrected, not rerun.
* ``core_zgw``: passed with CMAC jobs (crypto core document, "What was run"). ``core_bc``: the
  run had not finished when this was written (not a pass).
* ``formal``: ``cmac_chain_slot`` (AesSlot_A: one block in flight per slot and a slot in range;
  AesHold_A: a refused request is held) proved by abc pdr. ``cmac_chain_count`` (MacLive_A: a
  MAC ends a complete message in progress; Blocks_A: the blocks taken and not yet requested fit
  the regions and stage I) is a listed known failure: in one proof with the two above, abc pdr
  left both undecided after 900 s; the file alone was not run.

Not run: ``make perf`` (no CMAC traffic at the top level: the formatter does not issue CMAC jobs
yet), the top-level tests with CMAC jobs, synthesis of the unit.
