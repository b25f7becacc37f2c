==============================================
Queue scheduler (jice_sched) microarchitecture
==============================================

``jice_sched`` takes descriptors from the rings, checks them and issues one job per descriptor
to the formatter (``jice_job_t`` and read segments) and to the write DMA (``jice_wjob_t`` and
output segments), in one global order. It prefetches up to PrefetchDepth descriptors per queue,
selects queues by weighted round robin in rounds of credit, walks the gather and scatter lists of
up to four jobs at once, and counts completions.
The port list is the one of the architecture specification, section "Unit ports". Sources:
``rtl/sched/jice_sched*.sv``, file list ``rtl/sched/sched.f``.

Structure
=========

::

   qcfg_i, qprod_i, qflush_i        rd_data_i (RD_DESC)            rd_data_i (RD_LIST)
            |                            |                               |
            v                            v                               v
   jice_sched_fetch --- rd req ---> prefetch RAM        jice_sched_list: 4 job slots, list RAM
   queue indices, fetch counts,     (jice_ram_2p)       request -> walk (jice_sched_list_walk)
   WRR (jice_sched_wrr) - hand-over ---+                  -> emit (jice_sched_list_emit)
            |                          v                   ^ walk start   | result, segments
            |                 jice_sched_decode -----------+              v
            |                 read-out, 64-byte register, --FIFO--> jice_sched_issue
            |                 checks                                 --> job_o, rseg_o,
            |                                                            wjob_o, wseg_o
   rd_req_o <- request FIFO <- list requests first, then prefetch requests
   rec_req_i, cpl_evt_i --> record and completion indices;  qstat_o, idle_o

======================  ========================================================================
Module                  Function
======================  ========================================================================
jice_sched              units, prefetch buffer RAM, read request arbitration and FIFO, read data
                        routing by client, inline grant, idle, port assertions
jice_sched_fetch        queue indices, fetch counts, fetch pick and request, read data landing,
                        WRR hand-over, completion index, flush, queue status
jice_sched_wrr          weighted round robin of the queues in rounds of credit
jice_sched_decode       prefetch buffer read-out, descriptor assembly, checks, decode FIFO,
                        credit, start of the list walk of a gather job
jice_sched_list         job slots of the list walks, first list reads, read records, landing
                        and entry checks, list buffer RAMs, read port sharing
jice_sched_list_walk    entry walk and checks of one slot at a time, continuation reads, result
jice_sched_list_emit    walk result to issue, then the slot's segments
jice_sched_issue        job, write job and segment pushes into four output FIFOs
jice_sched_pkg          issue window, list buffer geometry, list walk records, pointer,
                        list-read and ring-mask helpers, prefetch buffer geometry
jice_sched_types.svh    stage records whose widths follow the configuration (hand-over,
                        decoded descriptor, walk request), declared in each module from its Cfg
======================  ========================================================================

Queue indices
=============

Each queue has five free-running 16-bit indices, compared modulo 2^16:

=====  ==========================================================  =================
Index  Meaning                                                     Reported as
=====  ==========================================================  =================
req    descriptors requested from memory                           
land   descriptors whose last word has arrived                     
take   descriptors handed to decode (a job will be issued)         Q_CONS
rec    completion record writes requested by the write DMA         ``qstat_o.rec``
cpl    completion events received                                  Q_CPL
=====  ==========================================================  =================

``take <= land <= req <= PROD``, ``cpl <= rec <= take`` and ``req - take <= PrefetchDepth``
always hold (assertions).
Q_STATUS.BUSY is ``req != take`` or ``take != cpl`` or a flush in progress.

Prefetch
========

The prefetch buffer is one ``jice_ram_2p`` with one bus word per entry, addressed
``{queue, slot, beat}`` with slot = index mod PrefetchDepth (a power of two: 1, 2 or 4) and
DescBeats = 64 / DataBytes beats per descriptor. Zonal-gateway: 128 x 128 bits (register-file
macros); body-controller: 64 x 64 bits (flops).

A registered fetch count per queue is computed each cycle from the queue state: the available
descriptors ``PROD - req`` and the free slots ``PrefetchDepth - (req - take)``, both clamped to
PrefetchDepth, and the slots to the ring end (from the complement of the slot bits under the
ring mask, no modulo). The count is min(available, free, to ring end): a read takes every free
slot, up to four descriptors (256 bytes, 16 beats at 128 bits), and never crosses the ring end.
When the read is made depends on the queue's need:

* at once, as soon as one slot frees and the ring has more, when the queue's WRR credit left in
  the round exceeds the descriptors it holds (prefetched or in flight, ``req - take``), or when
  no other queue has work (its next turn follows at once). A queue in its turn is therefore
  refilled while it runs and never waits the full read latency for its next descriptor;
* otherwise once the read takes at least half of the buffer (two descriptors at PrefetchDepth 4)
  or all that is available: short descriptor reads cost read bursts, and the cycle budget of
  short jobs counts on descriptors arriving several per burst (one descriptor read per job
  gives three read bursts per job, more than the 16 read IDs hold at one job per 10 cycles;
  budget, target 2), while a refill that waits for the whole buffer lets the queue run dry and
  hold up the WRR round (below).

A round-robin pick over queues with a nonzero count (queue and global enable set, no flush)
loads the request register and advances ``req`` by the count in the same cycle. Because the
count register lags the state by one cycle, the picked queue is blocked for the next cycle.
In the following cycle the address ``dbase + slot * 64`` is added into a two-entry request FIFO.
The space of every requested descriptor is reserved before the request (``req - take``), so the
read data of client RD_DESC is accepted on every cycle.

Read data of one descriptor arrives as DescBeats consecutive full words (the ring base is
64-byte aligned); the queue comes from the ``user`` field, the slot from that queue's ``land``
index and the beat from one word counter. On the last word ``land`` advances and the slot's
error bit records whether any of its words had ``err``.

Queue selection and inline priority
===================================

``jice_sched_wrr`` arbitrates in rounds of credit, with Q_CTRL.WEIGHT as weight. At the start
of a round every queue gets max(WEIGHT, 1) credits; a hand-over takes one credit of its queue.
The grant goes to the first queue in round-robin order from the current holder (the holder
first) that has a landed descriptor (``land != take``, queue and global enable, no flush) and
credit left, so a holder keeps the grant for up to its credit. A queue with work (a descriptor
of its ring not yet handed over) whose descriptors are still in flight keeps its credit: the
grant passes to the next queue with a landed descriptor and credit and comes back to it within
the round, so no queue loses its turn to the read latency. The round ends only when no queue
with work has credit left; the credits are reloaded in the next cycle (no grant in that cycle)
and the new round starts with the queue after the last holder. Under saturation each queue
gets exactly max(WEIGHT, 1) hand-overs per round, whatever the read latency; when every queue
with credit waits for its descriptors, hand-overs wait too (the shares are kept, not the rate).
A grant that decode does not accept is held on the next cycle while its queue still has a
landed descriptor. The accepted hand-over carries queue, index, slot, error bit, completion ring
base and ``(index mod size) * 16``, and advances ``take``.

The scheduler has no inline request port: the inline port's strict priority is taken at the
crypto core's item input, block by block, so it never stops the job hand-over (decode's
hand-over hold input is tied to 0).

Read-out and checks
===================

Decode reads the DescBeats words of a descriptor on consecutive cycles, assembles them into a
512-bit register and checks it in the cycle after the last word arrives; the result enters the
decode FIFO of IssueWindow = 4 entries. The next hand-over is taken in the cycle of the last
read, so reads run back to back: one descriptor per DescBeats cycles (4 at 128 bits). The
completion address ``cbase + (index mod size) * 16`` is added while the descriptor is read. A
credit counter allows a hand-over only while fewer than IssueWindow descriptors are between
hand-over and the FIFO output, so the pipeline never stalls. A gather descriptor with ST_OK
also starts its list walk in the cycle it enters the FIFO (below), while the jobs ahead of it
are still issuing.

Checks, in the order of the detail codes (the first failing one gives the detail), as the
programming model orders them (section "Status codes"). A GCM job (CMAC bit, word 0 bit 12,
clear) takes the checks of codes 1 to 7, an AES-CMAC job those of codes 1, 4, 6, 7 and 8 to 11:

=====================  =======================================================================
Status / detail        Condition
=====================  =======================================================================
ST_DESC_RD_ERR         a word of the descriptor returned an error (cookie and IRQ taken as 0)
MAL_RESERVED           word 0 bits 15:13, 23:21, 31; word 1 bits 63:32; GCM: word 7 if IV_LEN > 16
MAL_IV_LEN             GCM: IV_LEN 0 or above 64
MAL_TAG_LEN            GCM: TAG_LEN not 4, 8, 12..16
MAL_CTX                CTX not below NumContexts
MAL_GMAC_TEXT          GCM: GMAC with TEXT_LEN not 0
MAL_ADDR               a bit at or above AddrWidth in a pointer that is used: GCM: AAD
                       (AAD_LEN > 0), text and output (TEXT_LEN > 0), tag (always), IV
                       (IV_LEN > 16); CMAC: message (TEXT_LEN > 0) and MAC (always)
MAL_LIST               gather form: a used list pointer not 16-byte aligned (CMAC: the message
                       list only)
MAL_CMAC_AAD           CMAC with AAD_LEN not 0
MAL_CMAC_IV            CMAC with IV_LEN not 0
MAL_MAC_LEN            CMAC with TAG_LEN 0 or above 16
MAL_CMAC_GMAC          CMAC with the GMAC bit set
=====================  =======================================================================

A CMAC job's message is its text: it has text read segments like a GCM job (one segment in the
compact form, the message list's entries in the gather form) and no output. Its list walk reads
no scatter list (``out_list`` clear in the walk request), so words 2 and 4 are never read, and
issue gives it no output segments and a write job with ``text_len`` 0; the write job's
``tag_len`` is the MAC length and ``tag_wr`` is set for a generate.

List entry
==========

A gather or scatter list entry is 16 bytes (programming model, section "Descriptor"):

=========  =======================================================================
Bytes      Field
=========  =======================================================================
0..7       buffer pointer (any byte alignment; bits at or above AddrWidth zero)
8..9       length in bytes, 1..65535
10..15     reserved: ignored (neither checked nor used)
=========  =======================================================================

A list has as many entries as its lengths need to sum to its field (AAD_LEN for the AAD list,
TEXT_LEN for the text and output lists), at most MaxListEntries = 8. The checks of one entry,
in this order (the first failing one ends the walk; the reserved bytes take no part):

1. a read error on any bus word of the entry: ST_RD_ERR;
2. the length: zero, or the running sum passing the field: ST_MALFORMED, MAL_LIST (detail 7);
3. the pointer: a bit at or above AddrWidth: ST_MALFORMED, MAL_ADDR (detail 6).

The length is checked before the pointer, so an entry with both faults gives detail 7, against
the order of the descriptor checks (where MAL_ADDR, detail 6, comes before MAL_LIST): the
programming model orders the list checks by entry, then within an entry in the order above.
Eight entries that sum short of the field give MAL_LIST at the eighth (no ninth entry is
read). The entry whose length reaches the sum ends the list: entries after it, even when the
same read fetched them, are never checked, so a read error on them does not count. The lists
are walked AAD, text, then output, so a fault in an earlier list hides any in a later one.

List walk
=========

The list walker (``jice_sched_list``) has IssueWindow = 4 job slots, taken in job order when
decode starts a walk and freed in job order when the job's segments are emitted. Decode's
credit counts every descriptor from hand-over to the end of its issue, so a walk always finds a
free slot. Three stages work on the slots in order, each behind the previous one, so the list
reads of up to four gather jobs are in flight at once while earlier jobs issue:

1. Request: for the slot at the request pointer, the first read of each list with a nonzero
   length (AAD when AAD_LEN > 0, text when TEXT_LEN > 0, output when TEXT_LEN > 0 and the job
   has output, that is not CMAC), one request per cycle, of
   up to ListReadEntries = 2 entries (32 bytes: most lists have one or two entries, and a short
   job then reads few beats), never past the list's 4 KiB page, so no read touches a page the
   list does not use. A record FIFO (13 entries: three first reads per slot and one
   continuation) says where each read's words land.
2. Landing: entries are written to the list buffer (``jice_ram_2p``, 128 x 64 bits, address
   ``{slot, list, entry}``) with their first checks precomputed: an entry whose words returned
   an error, or with length 0, is stored with length 0 and the failure (read error or zero
   length) in place of its pointer; a pointer with bits at or above AddrWidth sets a flag in a
   128 x 1 flag RAM beside it. Each slot owns 32 entries, so RD_LIST data is accepted on every
   cycle.
3. Walk (``jice_sched_list_walk``), slot at the walk pointer: the entries of the AAD, text and
   output lists in order, two cycles per entry (buffer read, check) as they land, with a 17-bit
   running sum. Checks of an entry, in the order of the programming model (section "Status
   codes", lists): a read error gives ST_RD_ERR; a zero length or a sum past the field gives
   MAL_LIST; then a pointer with bits at or above AddrWidth gives MAL_ADDR; the reserved bytes
   10..15 are ignored. A ninth entry needed gives MAL_LIST. The first failure ends the walk.
   When the walk reaches the last requested entry of a list before its sum is reached, it
   requests the next entries (up to ListReadEntries, from ``base + fetched * 16``, never past a
   page end, so a list that crosses a page continues at the next page) and waits for them;
   continuation requests go before first reads. The result (status, detail, entry counts) is
   kept in the slot once every read of the slot has landed, so entries read past the end of a
   list never land in a freed slot.
4. Emit (``jice_sched_list_emit``), slot at the emit pointer: the result goes to issue when the
   job reaches the head of issue; with ST_OK the emitter then reads the entries again and sends
   them as segments, the output list on ``wseg`` first, then the AAD and text lists on
   ``rseg``, one segment per cycle when issue takes them. The emitter has the buffer read port
   first; an entry it read is held in a register while its segment waits, because the walk may
   read the buffer meanwhile.

The output list goes first so that the write DMA holds every destination of the job before any
of its text can reach it: the formatter may stall the read-segment stream while the job's data
drains to the write DMA, and the output segments never wait behind it.

Issue
=====

For the descriptor at the head of the decode FIFO, issue pushes the job record, the write job,
the read segments and the output segments into four two-entry output FIFOs, each push on its
own as its FIFO has room; the head leaves when all pushes are done. A compact job with one read
segment issues in one cycle, with two in two.

=================  ==========================================================================
Field              Value
=================  ==========================================================================
job.status/detail  decode's, or the list walker's for a gather job with decode ST_OK (taken
                   when the job is at the head of issue)
job.aad/text_len   the descriptor's with ST_OK, else 0
job.aad/text_segs  compact: 1 if AAD_LEN (TEXT_LEN) > 0; gather: entry counts; else 0
job.iv_inline      words 6 and 7 (bus order); ``iv_ptr`` = word 6
job.cmac           the CMAC bit
wjob.cpl_addr      cbase + (index mod size) * 16
wjob.tag_wr        status ST_OK and (encryption, GMAC or CMAC generate)
wjob.text_len      TEXT_LEN with ST_OK for a GCM job, else 0 (a CMAC job writes no output)
wjob.dst_segs      compact: 1 if TEXT_LEN > 0 and not CMAC; gather: output entry count; else 0
wjob.cookie, irq   from the descriptor (0 for ST_DESC_RD_ERR)
=================  ==========================================================================

A job with a status other than ST_OK has no segments; its completion is written by the write
DMA with that status.

Completions and flush
=====================

Each record request of the write DMA (``rec_req_valid_i`` with ``rec_req_qid_i``) advances ``rec``
of its queue; it comes after the job's data and tag writes were acknowledged and before the
record's AW and W, so a record that software can read in memory is always counted in ``rec``.
The register file bounds a new PROD by ``rec`` (PROD - rec at most the ring size): software may
reuse a slot as soon as it has taken the slot's record by PHASE, which can be before the record's
B response, and the descriptor of that slot was read before its job ran. Each completion event
advances ``cpl`` of its queue. Events arrive in job order, so per queue
in index order; assertions check that the event's index equals ``cpl`` and that the queue has a
job in flight (``take != cpl``).

A flush pulse (queue disabled) starts a flush: the queue takes no part in fetch or hand-over,
and the flush ends when its reads have landed (``land == req``) and its jobs have completed
(``take == cpl``, so ``rec`` equals them too). At the end ``req``, ``land``, ``take``, ``rec`` and
``cpl`` are all set to PROD, which
drops the prefetched descriptors, and FLUSHED is set; it clears when the queue is enabled or a
new flush starts. ``qstat_o.flushing`` reports the pending flush to the register file, which
refuses ENABLE = 1 and PROD writes of the queue until the flush ends ("Register file
microarchitecture", section "Queue-state checks"): PROD at the flush end is PROD at its start,
so the flush drops no descriptor posted after it began, and no enabled queue is flushed.

``idle_o`` (registered in fetch): no descriptor read outstanding, no job taken and not
completed, no landed descriptor of an enabled queue waiting for hand-over, no flush in progress,
decode empty and the list walker idle.

Ordering and deadlock freedom
=============================

The decode FIFO, the list walker and issue keep the hand-over order, and issue pushes the four
streams of one job before it takes the next, so job, write job and both segment streams are in
one global job order. The scheduler's read data (RD_DESC, RD_LIST) is always accepted because
its space is reserved before each request (prefetch slots, list buffer entries), so the shared
in-order read data stream never waits for the scheduler. List requests go before prefetch
requests into the read request FIFO, since the job at the head of issue waits for them.

Throughput and latency
======================

Compact job of a landed descriptor: hand-over, DescBeats + 2 cycles to the decode FIFO, one
cycle to the head, one issue cycle, one output FIFO cycle: about 9 cycles at 128 bits. One
descriptor leaves the prefetch buffer per DescBeats cycles.

Gather job: its walk starts when it is decoded, so its list read latency overlaps the issue of
the up to three descriptors ahead of it; a walk costs the list read latency plus two cycles per
entry, and its segments leave at one per cycle. Compact jobs behind a gather job still issue
after it (issue is in order), but they no longer wait for its list reads to start.

Measured at the top level (``make perf``, memory with a fixed 50-cycle read latency; figures in
the README): target 2 (64-byte jobs, 16-byte AAD, key change on every job, eight queues of
weights 1 to 4) 9.12 cycles per job (9.81 before the refill, WRR and list walk changes; with
the same WRR, 10.09 with a refill of every slot as soon as one frees, which takes one
descriptor read per job, and 10.97 with a refill only when the whole buffer is free, which lets
queues run dry in their turn); 64-byte gather jobs with one entry per list: 21.6 cycles per job
(the list walks of four jobs overlap; one walk, from hand-over to issue, takes about 90 cycles
with the list reads queued among the data reads), and 23.7 in turn with compact jobs (the
compact jobs take places of the issue window, so only two walks overlap). WRR shares under
saturation (``top_wrr``, weights 5 to 15 in two orders, 16-byte jobs, memory with random
latency and backpressure): every queue's share equals its weight ratio exactly over 10 rounds
at zonal-gateway (770 jobs, 8.4 and 9.3 cycles per job) and 30 rounds at body-controller (600
jobs, 31 cycles per job).

Timing (500 MHz)
================

The longest paths, by construction: the fetch count (16-bit subtract, clamps and three small
minimums from registers, the credit compare and the other queues' work, into the count
register); the fetch pick (round robin over registered counts, then a 16-bit add of ``req``);
the hand-over (WRR grant from index compares and credits, a rotating priority from the
holder, then N:1 muxes into the read-out registers); the checks (reserved-bit ORs, small
compares and a priority select from the 512-bit register into the decode FIFO and the walk
slot); the list check (slot and list muxes, a 17-bit add and compares from the list RAM output
into the walker state). Address adds (48 bits) each have a register stage of their own:
descriptor address between the request register and the request FIFO, completion address
during the read-out, continuation address in the walker (``base + fetched * 16``, registered
before the request).

Clock gates: each register bank of about 32 bits or more whose enable is a valid or a load
condition has its own ``jice_clk_gate`` (the platform's ICG cell at synthesis) in place of an
enable multiplexer, opened by that condition in the cycle the bank loads, so no cycle is added;
the bank is written without an enable on the gated clock. Gated banks: in the fetch stage, the
fetch request fields (queue, count, ring base address, ring slot, opened by the request load)
and the descriptor read request FIFO; the read request FIFO of ``jice_sched``
(clock-gated ``jice_fifo``); in the read-out, the record being read (``meta_rd_q``), its completion
address (``cpl_addr_rd_q``, 48 bits, opened while the descriptor is read), the assembly record
(queue, index, completion address) and each bus word of the 64-byte descriptor (one gate per
word, opened by the registered read-data valid and word index), and the decode FIFO entries;
the walk request of each list slot (``slot_walk_q``), the first word of a list entry at 64 bits
(``word0_q``), the walker's continuation address (``cont_addr_q``, 48 bits, opened in the check
cycle of an entry) and the entry presented by the emit stage (``seg_q``); the four output FIFOs
of the issue stage. The prefetch buffer and the list buffers stay behind ``jice_ram_2p``; the
walk results (28 bits a slot, in the walker and in issue), counts, pointers and the other
control state stay on ``clk_i``. ``test_en_i`` opens every gate for scan.

Arrays: the memories that Yosys infers from the scheduler at zonal-gateway (``read_slang``,
``proc``, ``memory -nomap``, without the macro mapping) are, in bits, the prefetch buffer
(16,384) and the list buffer (8,192), both over 4,096 and inside ``jice_ram_2p``, the list
high-pointer flags (128, also a ``jice_ram_2p``), the list read record FIFO (13 x 11) and the
walk results (4 x 28). The largest flop banks are the decode FIFO entries (1,964 bits in all),
the walk requests of the four list slots (716) and the issue stage's job FIFO (642); no FIFO of
the scheduler is deeper than 16 entries.

Checks
======

Concurrent assertions: valid/ready hold on every output and internal stream (the walker's
request held until taken, its result until issue takes it), FIFO room reserved by the decode
credit and by the walker's record FIFO, credit range, prefetch credit ``req - take <=
PrefetchDepth`` and ``land`` between ``take`` and ``req`` per queue, read data only for an
outstanding read and with the expected client and byte count, a stream's ``last`` only at a
descriptor or record end, WRR grant one-hot and only to a queue with a landed descriptor and
credit, no grant in the reload cycle, a grant not accepted held, credit rising only at a round
end, a landed descriptor counted as work; completion index order and in-flight check, flush
only of a disabled queue and nothing else moving a queue's indices at its flush end; a free
walker slot for every walk request, slot pointers in order, list entries landing in order into
an occupied slot, entries read only after they landed, a slot freed only after all its reads
landed, walk results with counts for exactly the job's lists, walker segments only after the
result, within its counts and with a nonzero length, no segments for a job that is not ST_OK,
inline grant only on request. Elaboration checks, each naming the configuration field:
PrefetchDepth 1, 2 or 4; NumQueues 1..8; DataWidth 64 or 128; NumContexts 1..256; UserWidth
holds a queue.

What was run
============

Lint of the scheduler alone (a wrapper per configuration: zonal-gateway, body-controller, the
mid-range test configuration, and NumQueues = 1, NumContexts = 1, PrefetchDepth = 1 at 64
bits): Verilator ``-Wall`` clean but for the two constant comparisons of the fetch count at
PrefetchDepth = 1, slang with ``-Werror=inferred-latch`` clean, Yosys ``hierarchy; proc; check
-assert`` with ``JICE_NO_ASSERT`` clean in all four; Verible format check of every scheduler
file.

Top-level tests, both shipped configurations (zonal-gateway, body-controller), assertions on:
``top_smoke``, ``top_directed``, ``top_errors``, ``top_random``, ``top_perf``, ``top_wrr``
(shares under saturation, above) and ``top_lists`` (the order of the list entry checks and the
reserved entry bytes, below), all passing; ``top_random_macro`` with the ASAP7 macro models.
``top_lists`` sets the reserved bytes of every entry of lists of one to eight entries (also
lists crossing a 4 KiB page after one to three entries), and checks each precedence of the
programming model: zero length with a high pointer (detail 7), a high pointer with reserved
bytes (detail 6), a high pointer in an entry whose length passes the sum (detail 7), entries in
order, the AAD list before the text list, a read error before a later pointer, a read error on
the entry after the end of a list (not checked), a read error on bytes 8..15 only; then 40
random jobs with reserved entry bytes run several at a time.

A development bench outside the repository (the scheduler alone; a byte memory, an in-order read
model with a 50-cycle latency, random gaps and request backpressure, sinks with random
backpressure, completion events in job order after random delays; expected jobs, write jobs
and segment streams from the reference model's descriptor checks and list reads): random
compact and gather jobs with every malformed kind, list faults (zero length, nine entries,
short and long sums, high pointers alone and with a zero length or a long sum, read errors,
reserved bytes), lists near page ends, descriptor read errors, ring wraps, flushes of disabled
queues with descriptors prefetched and in flight, inline stops; 800 jobs on each of 14 seeds
at zonal-gateway, body-controller and the mid-range configuration; the WRR shares (exact at both configurations) and the throughput (compact
64-byte jobs, sinks always ready: 4.8 cycles per job at zonal-gateway, 12.6 at body-controller,
set by the prefetch of two queues against the read latency). One-line faults in the walker were
caught by it.

On the RTL with the clock gates of section "Timing (500 MHz)": ``top_lists``, ``top_lists_bc``,
``top_errors``, ``top_errors_bc``, ``top_flush``, ``top_wrr`` and ``top_smoke_macro`` (every
clock gate on the ICG cell model, the prefetch and list buffers on the register-file models)
pass; Verilator ``-Wall`` and slang on ``jice_top`` and the three-configuration wrapper, and
Yosys ``hierarchy; proc; check -assert`` on the scheduler alone, are clean. Not run: scan
(``test_en_i`` high) in simulation.

On the RTL with the AES-CMAC checks: the decode unit testbench ``dv/unit/sched_decode`` and
``sched_decode_bc`` (6,000 random GCM and CMAC descriptors each, faults of every check, alone and
several at once; status, detail, fields and walk requests against the testbench's reading of
the programming model; every detail code seen, MAL_CTX only at body-controller where a context
number can be out of range) passed; a copy of decode whose CMAC list check also read the
ignored output pointer failed it.
Top-level tests with GCM traffic on this RTL: ``top_directed``, ``top_errors``,
``top_directed_bc`` and ``top_errors_bc`` passed; ``top_smoke`` passed on the RTL before its
assertions were reworded and formatted (no logic change). Not finished when this was written:
``top_random``, ``top_random_bc``, ``top_keys_policy``, ``top_keys_policy_bc``, ``top_smoke_bc``;
not run: the other top-level tests, and any top-level test with a CMAC descriptor (the reference
model has no CMAC on this RTL).

Not run: a formal proof of ``jice_sched_wrr`` (the proven ``jice_wrr_arb`` is no longer used by
the scheduler); synthesis and timing of the scheduler; the mid-range configuration at the top
level beyond ``top_smoke_mid`` and ``top_directed_mid``.

Limitations
===========

* Issue is in order: a compact job behind a gather job issues after it; the walk of the gather
  job starts early but compact jobs take places of the issue window of four, so gather jobs
  interleaved with compact jobs overlap fewer walks (23.7 cycles per job above).
* A list longer than ListReadEntries = 2 entries needs a continuation read per two further
  entries, each a read latency for its job (and, as issue is in order, for the jobs behind it).
* Under saturation the WRR keeps the shares, not the rate: when every queue with credit left in
  the round waits for its descriptors (a queue whose weight asks for more than four descriptors
  per read latency), hand-overs wait too.
* PrefetchDepth 3 is not supported (the slot is the index modulo a power of two).
* Disabling a queue keeps its prefetched descriptors; software flushes a queue before changing
  its ring registers (register map, "Access details").
