=============================================
Queue scheduler (jice_sched) microarchitecture
=============================================

``jice_sched`` takes descriptors from the rings, checks them and issues one job per descriptor
to the formatter (``jice_job_t`` and read segments) and to the write DMA (``jice_wjob_t`` and
output segments), in one global order. It prefetches up to PrefetchDepth descriptors per queue,
selects queues by weighted round robin, walks gather and scatter lists, and counts completions.
The port list is the one of the architecture specification, section "Unit ports". Sources:
``rtl/sched/jice_sched*.sv``, file list ``rtl/sched/sched.f``.

Structure
=========

::

   qcfg_i, qprod_i, qflush_i        rd_data_i (RD_DESC)            rd_data_i (RD_LIST)
            |                            |                               |
            v                            v                               v
   jice_sched_fetch --- rd req ---> prefetch RAM        jice_sched_list (list RAM, walker)
   queue indices, fetch pick,       (jice_ram_2p)          ^ walk / result     | segments
   WRR (jice_wrr_arb) --- hand-over ---+                   |                   v
            |                          v                   |          +--> rseg_o, wseg_o
            |                 jice_sched_decode --FIFO--> jice_sched_issue --> job_o, wjob_o
            |                 read-out, 64-byte register,   (output FIFOs)
            |                 checks                       
   rd_req_o <- request FIFO <- list requests first, then prefetch requests
   cpl_evt_i --> completion index;  qstat_o, idle_o, inl_gnt_o

=================  ==========================================================================
Module             Function
=================  ==========================================================================
jice_sched         units, prefetch buffer RAM, read request arbitration and FIFO, read data
                   routing by client, inline grant, idle, port assertions
jice_sched_fetch   queue indices, fetch counts, fetch pick and request, read data landing,
                   WRR hand-over, completion index, flush, queue status
jice_sched_decode  prefetch buffer read-out, descriptor assembly, checks, decode FIFO, credit
jice_sched_list    list reads, list buffer RAM, walk and checks, segment emission
jice_sched_issue   job, write job and segment pushes into four output FIFOs
jice_sched_pkg     buffer geometry, stage records, pointer and ring-mask helpers
=================  ==========================================================================

Queue indices
=============

Each queue has four free-running 16-bit indices, compared modulo 2^16:

=====  ==========================================================  =================
Index  Meaning                                                     Reported as
=====  ==========================================================  =================
req    descriptors requested from memory                           
land   descriptors whose last word has arrived                     
take   descriptors handed to decode (a job will be issued)         Q_CONS
cpl    completion events received                                  Q_CPL
=====  ==========================================================  =================

``take <= land <= req <= PROD`` and ``req - take <= PrefetchDepth`` always hold (assertions).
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
ring mask, no modulo). The count is min(available, free, to ring end), and it is nonzero only
when the free slots cover min(available, to ring end, FetchBatch), FetchBatch = PrefetchDepth:
a queue is refilled in one read of up to four descriptors (256 bytes, 16 beats at 128 bits)
unless fewer are available, as the cycle budget assumes. A read never crosses the ring end.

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

``jice_wrr_arb`` arbitrates over the queues with a landed descriptor (``land != take``, queue
and global enable, no flush) with Q_CTRL.WEIGHT as weight: a queue keeps the grant for up to
max(WEIGHT, 1) hand-overs. A grant is accepted when decode can take a descriptor; the hand-over
carries queue, index, slot, error bit, completion ring base and ``(index mod size) * 16``, and
advances ``take``.

``inl_req_i`` stops hand-overs in the same cycle. ``inl_gnt_o`` (registered) rises when no
descriptor is between hand-over and the output FIFOs: every job already issued is complete in
the output FIFOs, so the job and segment streams are at a job boundary. ``jice_top`` ties
``inl_req_i`` to 0 while the inline port is not built.

Read-out and checks
===================

Decode reads the DescBeats words of a descriptor on consecutive cycles, assembles them into a
512-bit register and checks it in the cycle after the last word arrives; the result enters a
two-entry decode FIFO. The next hand-over is taken in the cycle of the last read, so reads run
back to back: one descriptor per DescBeats cycles (4 at 128 bits). The completion address
``cbase + (index mod size) * 16`` is added while the descriptor is read. A credit counter allows
a hand-over only while fewer than two descriptors are between hand-over and the FIFO output, so
the pipeline never stalls.

Checks, in the order of the detail codes (the first failing one gives the detail):

=====================  =======================================================================
Status / detail        Condition
=====================  =======================================================================
ST_DESC_RD_ERR         a word of the descriptor returned an error (cookie and IRQ taken as 0)
MAL_RESERVED           word 0 bits 15:12, 23:21, 31; word 1 bits 63:32; word 7 if IV_LEN > 16
MAL_IV_LEN             IV_LEN 0 or above 64
MAL_TAG_LEN            TAG_LEN not 4, 8, 12..16
MAL_CTX                CTX not below NumContexts
MAL_GMAC_TEXT          GMAC with TEXT_LEN not 0
MAL_ADDR               a bit at or above AddrWidth in a pointer that is used: AAD (AAD_LEN > 0),
                       text and output (TEXT_LEN > 0), tag (always), IV (IV_LEN > 16)
MAL_LIST               gather form: a used list pointer not 16-byte aligned
=====================  =======================================================================

List walk
=========

A gather descriptor with ST_OK goes to the list walker when it reaches the head of issue; jobs
behind it wait (issue is in order). The walker handles one job at a time:

1. It requests the AAD list (AAD_LEN > 0), the text list and the output list (TEXT_LEN > 0),
   one read segment each of min(8, entries to the end of the list's 4 KiB page) entries: no
   read touches a page the list does not use. A record FIFO (4 entries) tells where each read's
   words land: eight entries of the list buffer per list.
2. As entries land, their checks are precomputed: read error, reserved bytes 10..15 not zero,
   pointer bits at or above AddrWidth. The list buffer (``jice_ram_2p``, 32 entries of pointer,
   length and three flags) holds them.
3. The walk reads the entries in order, AAD, text, output, two cycles per entry, with a 17-bit
   running sum. The first failure ends the walk: read error gives ST_RD_ERR; reserved bytes
   MAL_RESERVED; pointer MAL_ADDR; zero length, sum above the job length, or eight entries
   without reaching it MAL_LIST. A list that reaches its first read's last entry before the sum
   is reached is continued with one more read of the remaining entries at the next page.
4. After all of the job's list reads have landed, the result (status, detail, entry counts)
   goes to issue. With ST_OK the walker then emits the entries as segments: the output list on
   ``wseg`` first, then the AAD and text lists on ``rseg``.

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
job.status/detail  decode's, or the list walker's for a gather job with decode ST_OK
job.aad/text_len   the descriptor's with ST_OK, else 0
job.aad/text_segs  compact: 1 if AAD_LEN (TEXT_LEN) > 0; gather: entry counts; else 0
job.iv_inline      words 6 and 7 (bus order); ``iv_ptr`` = word 6
wjob.cpl_addr      cbase + (index mod size) * 16
wjob.tag_wr        status ST_OK and (encryption or GMAC)
wjob.text_len      TEXT_LEN with ST_OK, else 0
wjob.dst_segs      compact: 1 if TEXT_LEN > 0; gather: output entry count; else 0
wjob.cookie, irq   from the descriptor (0 for ST_DESC_RD_ERR)
=================  ==========================================================================

A job with a status other than ST_OK has no segments; its completion is written by the write
DMA with that status.

Completions and flush
=====================

Each completion event advances ``cpl`` of its queue. Events arrive in job order, so per queue
in index order; assertions check that the event's index equals ``cpl`` and that the queue has a
job in flight (``take != cpl``).

A flush pulse (queue disabled) starts a flush: the queue takes no part in fetch or hand-over,
and the flush ends when its reads have landed (``land == req``) and its jobs have completed
(``take == cpl``). At the end ``req``, ``land``, ``take`` and ``cpl`` are all set to PROD, which
drops the prefetched descriptors, and FLUSHED is set; it clears when the queue is enabled or a
new flush starts.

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

Measured in the smoke bench below (read latency 50 cycles, sinks always ready, 15 compact jobs of
16-byte AAD and 64-byte text on each of the 8 queues, weight 1): 120 jobs in 651 cycles from the
doorbell to the last job, 5.4 cycles per job, with 40 descriptor reads (three descriptors per
read). Body-controller (2 queues, 64-bit bus, 8 beats per descriptor): 12.9 cycles per job, bound
by two queues of four prefetched descriptors against the 50-cycle read latency.

Gather jobs are walked one at a time, in order: a gather job costs the list read latency plus
about two cycles per entry walked and per segment emitted, and compact jobs behind it wait.

Timing (500 MHz)
================

The longest paths, by construction: the fetch count (16-bit subtract, clamps and three small
minimums from registers into the count register); the fetch pick (round robin over registered
counts, then a 16-bit add of ``req``); the hand-over (WRR grant from index compares, then N:1
muxes into the read-out registers); the checks (reserved-bit ORs, small compares and a priority
select from the 512-bit register into the decode FIFO); the list check (17-bit add and compares
from the list RAM output into the walker state). Address adds (48 bits) each have a register
stage of their own: descriptor address between the request register and the request FIFO,
completion address during the read-out, continuation address in the walker.

Checks
======

Concurrent assertions: valid/ready hold on every output and internal stream, FIFO room reserved
by the decode credit and by the walker's record FIFO, credit range, prefetch credit ``req - take
<= PrefetchDepth`` and ``land`` between ``take`` and ``req`` per queue, read data only for an
outstanding read and with the expected client and byte count, a stream's ``last`` only at a
descriptor or record end, WRR grant one-hot and only to a queue with a landed descriptor,
completion index order and in-flight check, flush only of a disabled queue and nothing else
moving a queue's indices at its flush end, walker segments only after its result and within
its counts, no segments for a job that is not ST_OK, inline grant only on request. Elaboration
checks: PrefetchDepth 1, 2 or 4; NumQueues 1..8; DataWidth 64 or 128; UserWidth holds a queue.

What was run
============

Lint: Verilator ``-Wall`` and slang, zonal-gateway and body-controller, no warnings (waivers for
unconnected FIFO fill levels and unused input fields, each with its reason); Yosys ``hierarchy;
proc; check -assert`` with ``JICE_NO_ASSERT``, both configurations, clean.

A throwaway smoke bench outside the repository: a byte memory, an in-order read model (latency
20 or 50 cycles, random gaps, random request backpressure, error ranges), sinks with random
backpressure, completion events in job order after random delays. It posted compact jobs (with
and without AAD or text, GMAC, decryption), every malformed kind, a descriptor read error, ring
wraps, gather jobs (two- and three-entry lists, a text list continued across a page end, eight
AAD entries, sum mismatch, nine entries, reserved entry byte, list read error), a flush of a
disabled queue with four prefetched descriptors, and an inline stop; it checked every job and
write job field against records built from the descriptors, the segment streams in job order,
CONS, CPL and FLUSHED, and measured the throughput above. It passed four seeds in each
configuration with assertions on. The unit is not yet covered by a test in ``dv/``.

Limitations
===========

* Gather jobs are not overlapped: the list walk of one job and the issue of the jobs behind it
  are sequential.
* PrefetchDepth 3 is not supported (the slot is the index modulo a power of two).
* Disabling a queue keeps its prefetched descriptors; software flushes a queue before changing
  its ring registers (register map, "Access details").
