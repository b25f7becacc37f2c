=======================================
Write DMA (jice_wdma) microarchitecture
=======================================

``jice_wdma`` is the AXI4 write engine of Jerez-ICE. For every job, in the one global job order,
it writes the job's output bytes across the job's output segments, then the tag (encryption and
GMAC jobs whose result is ST_OK) or the MAC (AES-CMAC generate jobs whose result is ST_OK, 1 to
16 bytes), then the 16-byte completion record, and pulses a completion
event after the record's write response. It owns the AW, W and B channels of the AXI4 master.
The port list is the one of the architecture specification, section "Unit ports", with one more
output, ``stale_rsp_o`` (one pulse per dropped B response, section "Reset and stale responses"),
which ``jice_top`` connects to the register file's BUS_STALE counter. Sources:
``rtl/dma/jice_wdma*.sv``, file list ``rtl/dma/wdma.f`` (which also carries ``jice_dma_pkg.sv``,
the address helpers shared with the read DMA).

Inputs
======

All four input streams are in job order and independent of each other (no stream waits for
another at the unit boundary):

* ``wjob_i`` (``jice_wjob_t``): one per job, from the scheduler.
* ``seg_i`` (``jice_seg_t``): ``dst_segs`` output segments per job, from the scheduler.
* ``oblk_i`` (``jice_oblk_t``): the job's output blocks from the crypto core, bus order, 16 bytes
  each but the last (``last`` set, 1..16 bytes); exactly ``text_len`` bytes; none when
  ``text_len`` is 0.
* ``jres_i`` (``jice_jres_t``): one job result per job, from the crypto core.

Contract that the unit relies on and checks with assertions: ``dst_segs`` is 0 exactly when
``text_len`` is 0; the segment lengths of a job add up to the bytes of its output blocks (checked
where the data path ends a job: the job's last beat must use the job's last bus word and no beat
may reach into the next job's words); every block but the last of a job is full;
``jres.tag_len`` equals ``wjob.tag_len`` when the tag is written, 1..16 (a GCM tag of 4, 8 or 12
to 16 bytes, a CMAC MAC of any length from 1 to 16). An AES-CMAC job comes as a write job with
``text_len`` 0 and no segments (the unit does not know the mode): a generate writes its MAC
through the tag path (``tag_wr`` set, ``tag_len`` the MAC length), a verify writes only its
completion (``tag_wr`` clear). A job that ends without crypto
work after its write job was issued (for example a context found without a key) must still
deliver ``text_len`` bytes of output blocks, or carry ``text_len`` 0 and no segments: the unit
pairs blocks with jobs by byte count only.

Parameters and sizes
====================

Every module of the unit takes the configuration parameter ``Cfg`` (``jice_cfg_t``); its sizes
are functions of Cfg in ``jice_wdma_pkg``:

===============  =============================================  =============  ===============
Constant         Meaning                                        zonal-gateway  body-controller
===============  =============================================  =============  ===============
WdmaJobs         job table slots (jobs from write-job           64             16
                 acceptance to completion event), 2 x MaxJobs
SegFifoDepth     output segments buffered ahead of the          32             8
                 address generator, MaxJobs
MaxWriteBursts   bursts committed to AW without processed B,    64             16
                 2 x MaxJobs
BurstBytes       bytes of a full 16-beat burst                  256            128
ShortBeats       beats of the 32-byte tag/completion window     2              4
BufBeats         burst buffer: W beats of data bursts held      32             32
                 until their AW, two maximum bursts
JresDepth        job results waiting for their jobs' data       16             8
                 responses, MaxJobs but at most 16
===============  =============================================  =============  ===============

The job table is split by the stage that reads it, so that each array has one read port
(section "Job table and stages"). Arrays over 4,096 bits, and the storage of every FIFO deeper
than 16 entries, go through ``jice_ram_2p``; the others are flops (a slot's fields that are
written together, 36 bits or more, behind one clock gate per slot):

==========================  ====================  ==============  ==============  ==========
Array                       Written by, read by   zonal-gateway   body-ctrl.      Storage
==========================  ====================  ==============  ==============  ==========
completion fields: queue,   acceptance, completion stage   64 x 100 bits   16 x 98 bits    RAM wrapper
index, cookie, completion                         (6,400)         (1,568)
address, interrupt flag
tag fields: pointer,        acceptance, tag stage   64 x 54 bits    16 x 54         flops, gate
length, tag_wr; segment     (segment count:       and 64 x 4      and 16 x 4      per slot
count                       address generator)    (3,712)
result status and detail    tag stage, completion stage      64 x 16         16 x 16         flops
event fields: queue,        completion stage, completion   64 x 36         16 x 34         flops, gate
index, status, detail,      B response            (2,304)                         per slot
interrupt flag
per-slot flags (data,       several               64 x 5          16 x 5          flops
tag sent, error, data B,
tag B)
job result FIFO             crypto core, tag stage  16 x 154 bits   8 x 152 bits    gated flops
(JresDepth entries)                               (2,464)         (1,216)         (one gate
                                                                                  per entry)
burst buffer (W beats)      data path, W channel  32 x 145 bits   32 x 73 bits    RAM wrapper
                                                  (4,640)         (2,336)
segment FIFO (output        scheduler, address    32 x 64 bits    8 x 64 bits     RAM wrapper
segments, MaxJobs entries)  generator             (2,048)         (512)           / gated
                                                                                  flops
B-record FIFO               AW commit, B          64 x 9 bits     16 x 9 bits     RAM wrapper
(MaxWriteBursts entries)    response              (576)           (144)           / flops
==========================  ====================  ==============  ==============  ==========

With the platform's macros (``JICE_ASAP7_MACROS``) the completion-field RAM at zonal-gateway
maps to two fakeregfile_64x64 and the burst buffer to four fakeregfile_32x46; at
body-controller both stay flops. The two FIFOs are ``jice_ram_fifo`` where they are deeper than
16 entries (zonal-gateway: a ``jice_ram_2p`` of 2,048 and 576 bits, flops in the synthesis flow,
behind a three-entry flop output stage); at body-controller the segment FIFO is a
clock-gated ``jice_fifo`` and the record FIFO the flop build of ``jice_ram_fifo``. Every other array
of the unit is below 4,096 bits. The list of memories that Yosys infers from the unit at
zonal-gateway (``read_slang``, ``proc``, ``memory -nomap``, without the macro mapping) is, in
bits: the completion-field RAM (6,400) and the burst buffer (4,640), the only two over 4,096,
the segment FIFO RAM (2,048) and the B-record RAM (576), all four inside ``jice_ram_2p``; the
result status and detail tables (512 each); the command FIFOs of the address generator (220,
92) and of the short-write formatter (122), the two RAM FIFOs' output stages (192, 27) and the
W-order FIFO (20). The per-slot tag and event fields are gated registers, not memories. The
record FIFO holds up to three records more than MaxWriteBursts (its output stage); nothing
else is sized by that count.

Twice MaxJobs slots are needed because a job holds its slot from the moment the scheduler issues
it (long before its data) until its completion's write response: with a 50-cycle write response
latency, 64-byte jobs at one per 10 cycles occupy about 22 slots (read latency and crypto
pipeline ahead of the data, two write-response round trips after it).

Structure
=========

::

   wjob_i --> jice_wdma_job: job table (WdmaJobs slots), pointers alloc, ag, tag, cpl, retire
                |  ag: job headers         tag stage: jres_i -> tag request
                |                          completion stage: flags -> completion request
                v                                  |  request register
   seg_i --> jice_wdma_agen                        v
             segment FIFO -> seglen -> split      jice_wdma_short_wr: 32-byte window
                                       |       |                   |
                      data AW commands |       | tag/cpl AW        | tag/cpl beats
                      data-path cmds --+--+    v                   v
                                          |  jice_wdma_axi: AW commit (tag/cpl first) -> AW spill
   oblk_i --> jice_wdma_wdata <-----------+    W-order FIFO -> W mux ------------------> W spill
              block FIFO, downsizer,           B-record FIFO <---------------------------- b_i
              carry register, funnel shift,        ^     |
              beat FIFO                            |     |  B records and errors -> jice_wdma_job
                 |                    whole bursts |     v
                 v                                 | cpl_evt_o (after the completion's B)
              jice_wdma_wbuf: burst buffer (RAM, 32 beats) -> read FIFO -- data beats --> W mux

=================  ==========================================================================
Module             Function
=================  ==========================================================================
jice_wdma          wiring, idle, port assertions
jice_wdma_job      job table, tag stage, completion stage, B bookkeeping, events
jice_wdma_agen     address generator: segments to bursts (AW commands and data-path commands)
jice_wdma_wdata    data path: downsizer and realignment, one W beat per cycle
jice_wdma_wbuf     burst buffer: W beats of data bursts until the whole burst is in, then W
jice_wdma_short_wr short-write formatter: tag and completion bursts with strobes
jice_wdma_axi      AW commit, W ordering, B pairing, AXI4 rule assertions
jice_wdma_pkg      sizes as functions of a Cfg, burst kinds, W-order record, completion status
jice_wdma_types    internal types declared from Cfg (``jice_wdma_types.svh``): job slot, burst
                   commands, tag and completion requests, B records
=================  ==========================================================================

Job table and stages
====================

A write job takes the table slot at ``alloc`` (its job sequence number, ``seq``). Five pointers
with one wrap bit walk the table in order; each stage works on the job at its pointer:

==========  ===============================================================================
Pointer     Advances when
==========  ===============================================================================
alloc       the write job is accepted (``wjob_ready_o`` is low when alloc is one lap ahead of
            retire)
ag          the address generator takes the job's header (slot, segment count)
tag         tag stage (``tag_ptr_q``): the job result is taken. A job with data waits until its last data
            burst has been committed to AW (a credit counter of committed last data bursts).
            A job whose tag is due (``tag_wr`` set, result ST_OK, ``tag_len`` not 0) and that
            has data also waits until the B of its last data burst has been processed
            (``data_b_done``); the tag write is then requested only when none of the job's data
            writes returned an error. A job whose tag is not due does not wait.
cpl         completion stage (``cpl_ptr_q``): the B responses of the job's last data burst and, when a tag was written,
            of its last tag burst have been processed; the completion record is requested.
retire      (``retire_ptr_q``) the completion's B response arrived: the completion event pulses, the slot is free
==========  ===============================================================================

Per slot the unit keeps three flags, cleared when the slot is allocated and set by B responses:
``err`` (a data or tag write of the job returned SLVERR or DECERR), ``data_b_done`` (the B of
the last data burst was processed), ``tag_b_done`` (the B of the last tag burst was processed).
The tag and completion stages share one request register towards the short-write formatter; completions take it first
(a tag request waits at most while older completions are requested, and every completion depends
only on older tags, so neither starves).

Table reads. Each array has one reader, so each is read at one pointer: the address generator
reads the segment count at ``ag``, the tag stage the tag fields at ``tag``, the completion stage
the completion fields, the result and the flags at ``cpl``, and the completion B the event
fields at ``retire``. The completion fields sit in a ``jice_ram_2p`` (one cycle of read latency)
that the completion stage reads ahead: the read of job ``cpl`` is issued as soon as the job has
been accepted (its slot is behind ``alloc``) and again, for job ``cpl + 1``, in the cycle the
completion stage fires, so back-to-back completions lose no cycle; a flag records that the RAM
output holds job ``cpl``. The
read never meets the write of the same slot: the job read is behind ``alloc``, and a full lap
behind only when the table is full and takes no job. The completion stage writes the event fields
(queue, index, interrupt flag and the status and detail of the record) into the event table at
``cpl``; the completion B reads them at ``retire``. No write of the job can change the status
after the completion stage: its data and tag responses are in.

Address generator
=================

A segment (any address, 1..65535 bytes) is cut into bursts that never cross a BurstBytes-aligned
boundary: the first burst runs from the segment start to the next boundary, middle bursts are
full, the last ends at the segment end. A burst of BurstBytes is 16 beats, and BurstBytes divides
4 KiB, so no burst crosses a page and every AWLEN is at most 15. AW addresses are beat aligned;
strobes select the bytes. AWSIZE is log2(DataBytes), AWBURST INCR.

The segment-length stage (``seglen_*``) registers the segment with its length minus one (16-bit decrement alone in the cycle).
The split stage (``split_*``) loads, in one cycle, the in-burst offset of the last byte
(``addr[BurstOffWidth-1:0] + len - 1``, a 17-bit add whose upper bits are the number of further
bursts), the burst index inside the page, the page number and the page number plus one (a
36-bit increment alone in front of its register). The split stage then emits one burst per cycle; per burst
only the bits below BurstBytes take part: first and last byte offsets, beats
``(last >> log2 DataBytes) - (first >> log2 DataBytes)``, first and last byte lanes and the byte
counts of the first and last beat. After the last burst of a page the page number takes the
precomputed value and the increment restarts from it; the next page change is at least
4096 / BurstBytes cycles away. Every burst enters two FIFOs (four entries each): the AW command
FIFO and the data-path command FIFO.

Data path and downsizer
=======================

With DataWidth 128 a bus word is an output block. With DataWidth 64 each block gives one bus word
(at most eight bytes, the job's last block) or two (bytes 0..7, then 8..15): a half pointer selects
the half and the block leaves the block FIFO with its last half.

Realignment keeps three registers: ``cur_q`` (the bus word holding the next stream byte, the
carry register), ``off_q`` (that byte's offset inside its word) and ``have_q`` (cur_q holds it).
A beat with first lane ``lo`` and ``n`` bytes needs the bytes ``off .. off + n - 1`` counted from
the start of the word in cur_q (or of the next input word when ``have_q`` is 0, in which case
``off_q`` is 0). When ``off + n > DataBytes`` the beat also needs the next input word, which it
pops and which becomes cur_q. One funnel shift produces the beat::

   beat = upper DataWidth bits of ({hi_src, lo_word} << 8 * ((lo - off) mod DataBytes))
   lo_word = cur_q, or the input word when have_q is 0
   hi_src  = the input word when lo < off, else lo_word

so lane j below ``(lo - off) mod DataBytes`` takes a byte of lo_word and lane j at or above it a
byte of the next word (lo < off) or of lo_word (lo >= off). Bytes outside the strobe are driven
to zero. After the beat, ``off`` becomes ``(off + n) mod DataBytes`` and ``have`` is set when
that is not 0. The last beat of a job resets both, so every job starts on a fresh word. The beat
enters a two-entry beat FIFO; the data path produces one beat per cycle whenever the input
word, the command and FIFO space are there, across burst, segment and job boundaries.

Burst buffer
============

The data beats leave the data path into ``jice_wdma_wbuf``, a buffer of BufBeats = 32 positions
(two maximum bursts) in a ``jice_ram_2p``, written in arrival order and read in the same order
into a three-entry read FIFO that feeds the W channel. A beat is read as soon as it is in the
RAM (a count of written, unread positions) and the read FIFO has room for it and the read in
flight; a position is written again only after its read, so a read never meets the write of its
address. The buffer counts whole bursts: the write of a beat with ``last`` (the burst's last
beat) adds one in the cycle after, and the bus side takes one when it commits the burst's AW.
So a data burst's AW is committed only when every one of its beats is in the buffer, and its W
beats then wait for nothing but WREADY: a 16-beat burst no longer holds the slave's write path
while the crypto core produces it (about 80 cycles at body-controller), and an interconnect that
queues reads behind accepted writes cannot deadlock on a write waiting for data that needs those
reads. Two bursts keep the rate: one leaves on W while the next one fills.

Tag and completion writes
=========================

The short-write formatter takes a request of 1..16 bytes at any address: the tag (``tag_len``
bytes of ``jres.tag`` at ``tag_ptr``) or the completion record (16 bytes at ``cpl_addr``). It
shifts the bytes and their strobes into the 32-byte window that starts at the 16-byte-aligned
address at or below the request address; the window is ShortBeats bus beats, of which the ones
with a strobe set are written. A 4 KiB boundary can only fall in the middle of the window; when
the written bytes straddle it, the request becomes two bursts, the second at the start of the
next page (page number plus one computed when the window is loaded). The burst's AW command
enters a command FIFO with the burst's first beat, so its beats are always ready before its AW
is committed.

The completion record follows the programming model, section "Completion record" (fields
``Cpl*Lsb`` of ``jice_pkg``): word 0 holds STATUS [7:0], DETAIL [15:8], QUEUE [23:16] and IDX
[47:32], word 1 COOKIE [31:0]; every other bit is zero. A completion ring slot is 16-byte aligned,
so the record is one beat (DataWidth 128) or one burst of two beats (DataWidth 64); other
addresses are written correctly too.

Completion status and error handling
====================================

The completion status is, in this order of precedence:

1. the job result's status when it is neither ST_OK nor ST_AUTH_FAIL (ST_RD_ERR, ST_MALFORMED,
   ST_NO_KEY, ST_DESC_RD_ERR): that error arose earlier in the job; DETAIL is the result's
   detail;
2. ST_WR_ERR when any data or tag write of the job returned SLVERR or DECERR (DETAIL 0);
3. the job result's status, ST_AUTH_FAIL or ST_OK.

This is the precedence of the programming model (``programming.rst``). A completion record that
crosses a 4 KiB boundary is written as two bursts; the completion event waits for the response
of the second.

The output data of a job is written whatever its result (the result arrives after the data); the
tag is not written once a data write of its job has failed. The tag stage takes a job whose tag is
due only after the B response of the job's last data burst has been processed; responses return
in AW order, so by then every data response of the job is in and the error flag holds all of
them (it is set in the same cycle as ``data_b_done``). When one of them was SLVERR or DECERR, the
tag, which would vouch for output that is not in memory, is not written (no AW, no W), and the
job ends with ST_WR_ERR; its completion record follows as usual. The wait is a pipeline across
jobs, not a stall: the address generator, the data path and the bus keep taking the data of
later jobs (of any queue), their data responses keep arriving, and the results of the jobs
behind the waiting one are held in the job result FIFO (JresDepth entries, which the crypto core
fills without waiting while it has room). The cost is one write response round trip more per
job with a tag, in latency and in job table occupancy (section "Throughput and latency").

A write error ends only its job: the job's remaining writes still go out, its completion carries
the status, and the engine continues with the next job. When the completion record's own write
fails, the completion event carries ``cpl_err`` (the record in memory is then not trustworthy)
and the status the record would have held. EXOKAY counts as OKAY.

``rec_req_valid_o`` pulses, with the record's queue in ``rec_req_qid_o``, in the cycle after the
completion stage requests a record (one pulse per record, in job order, before the record's AW
and W): the scheduler counts the records whose write has started, which the register file takes
as the bound of a new PROD ("Register file microarchitecture", section "Queue-state checks").

ID use and ordering argument
============================

Every write uses AWID 0. AXI4 returns the write responses of one ID in the order of the AW
transfers, so a FIFO of burst records (kind data, tag or completion; job slot; last-burst flag),
pushed when a burst is committed and popped by each B response, pairs every response with its
burst without a lookup. ``b_ready_o`` is constant 1: a record is processed in the cycle its B
arrives.

A B response that answers no burst (none accepted on AW without its response, or a BID other
than 0) is dropped (section "Reset and stale responses").

Consequence: responses cannot overtake each other, so a slow write (for example to a slower
memory holding the completion rings) delays the responses of all later writes, and an
interconnect that routes one ID to different slaves may hold a write to a second slave until the
first slave has answered. Both cost latency, not correctness; the write streams of look-aside
jobs go to memory, where this ordering is the cheapest way to track them. It also makes the
ordering argument below simple. (The architecture specification, section "Interfaces between
units", still mentions one ID per job tag class; this document describes what is built.)

Why a completion is written only after all data and tag writes of its job are acknowledged:

* Every data and tag burst of a job gets a record in AW order. The last data burst of the job
  (``last`` set by the address generator on the last burst of the last segment) is committed
  after every other data burst of the job, and the last tag burst after the other tag burst,
  so with in-order responses the B of the flagged burst comes after the Bs of all earlier
  bursts of the same kind.
* The completion stage requests the completion of job N only when ``data_b_done`` (if the job has data) and
  ``tag_b_done`` (if a tag was written) of slot N are set, that is after those Bs were processed;
  the completion's AW is committed later still.
* The tag stage decides the tag write before the completion stage looks at the job (pointer order t > c),
  so ``tag_b_done`` is never needed for a job whose tag is still undecided. A tag is committed only
  after the B of its job's last data burst, so the tag's B follows every data B of the job.
* Completions are requested in job order (pointer c), committed in request order (one request
  register, one formatter, one command FIFO) and acknowledged in AW order, so the events leave
  in job order.

Other jobs' writes interleave freely: job N+1's data bursts are committed while job N waits for
its responses, and the completion of job N goes out between job N+1's bursts.

Bus side
========

A burst is committed when it enters the AW spill register; in that cycle its W-order entry
(source: data path or short-write formatter; length) and its B record are pushed. The W channel
takes beats from the source named by the oldest W-order entry and moves to the next entry after
the beat with WLAST, so W follows AW order with no bubble between bursts. W beats never wait for
AWREADY (a beat may reach the bus before its AW handshake), as AXI4 requires of a master.
Tag and completion bursts are committed before data bursts (at most three per job, so data is
never starved). A burst's AW is issued only when all its beats are buffered: a data burst is
committed only when the burst buffer holds the whole burst (section "Burst buffer"), and a tag or
completion burst has all its bytes in the short-write formatter's window register, from which its
beats leave one per cycle. Once an AW is accepted, the W channel therefore offers a beat in every
cycle until that burst's WLAST has been transferred (asserted as ``AwNeverWaitsForData_A``).
Limits: four W-order entries (bursts committed ahead of their beats), MaxWriteBursts records
(bursts without processed B).

Reset and stale responses
=========================

A reset of the engine alone (``rst_ni`` while the interconnect keeps running) forgets every
burst, but the interconnect may still return write responses of bursts issued before it.
``b_ready_o`` is high in reset too, so such responses are taken and lost while the engine is in
reset. After the reset the count of accepted AWs without a response is 0, so each response that
arrives is dropped: it pops no burst record and reaches no job. Each dropped response pulses
``stale_rsp_o`` for one cycle (a register, one cycle after the response), for the BUS_STALE
counter of the register file, and fails the assertion ``BStale_A`` in simulation (such a
response breaks the integration rule). Every write uses AWID 0 and the responses carry no other
mark, so once the engine has issued a new AW a late response of an old burst would be taken for
the new one's: the integration specification, section "Clocks and resets", requires that every
response of a burst issued before the reset reaches the engine before it issues a new AW.

Throughput and latency
======================

* W channel: one beat per cycle across burst, segment and job boundaries, and across data,
  tag and completion bursts, whenever the inputs deliver and AWREADY/WREADY allow.
* Address generator: one burst per cycle; data path: one beat per cycle (one block per cycle
  at DataWidth 128, one per two cycles at 64).
* Jobs in flight: up to WdmaJobs; the sustainable job rate is WdmaJobs divided by the time a job
  holds its slot, which for a job with a tag spans three write response round trips (data, tag,
  completion). Jobs whose results wait for their data responses: up to JresDepth; beyond that
  the crypto core waits to deliver a result. With 50-cycle write responses and 64-byte jobs at
  one per 10 cycles, an estimated six results wait and 28 slots are held (not measured).

Latency with no stalls, in cycles at the named ports (row one: the AW measured by the unit
test, the least lag from a block to its burst's AW, and the W beat counted from the pipeline
registers; rows three and four measured in the smoke bench described below; row two counted
from the pipeline registers):

=====================================================  ======================================
From                                                   To
=====================================================  ======================================
last output block of a burst at ``oblk_i``, cycle t    the burst's AW at ``aw_o``, t+5; its
                                                       last data beat at ``w_o``, t+6
job result at ``jres_i`` (data responses in), t        tag AW at ``aw_o``, t+5
B of the job's last data write at ``b_i`` (result      tag AW at ``aw_o``, u+5
waiting, tag due), u
B of the job's last data or tag write at ``b_i``, u    completion AW at ``aw_o``, u+5
B of the completion at ``b_i``, v                      ``cpl_evt_valid_o``, v+1
completion requested (completion stage fires), r       ``rec_req_valid_o`` with
                                                       ``rec_req_qid_o``, r+1; completion AW,
                                                       r+3
=====================================================  ======================================

So from the last output block to the completion AW: 6 + (write response latency of the last data
burst, counted from its last W beat) + 5 cycles for a job without a tag write, and for a job
with one another 5 + 1 + (write response latency of the tag burst) cycles, as the tag waits for
the job's data responses. Whole-burst buffering adds 3 cycles to
the first row (the AW used to leave with the burst's first beat; a burst's last beat now waits
for its buffer write and the whole-burst count) and nothing to the rate. The tag burst follows
the job's last data B, so its B is the job's last one.

Pipelining for 500 MHz
======================

Every unit output is a register (FIFO, spill register or output register); every input lands in
a FIFO or a register before arithmetic, except ``b_i``, which only indexes a flag table through
a registered record. No add is wider than 17 bits except the page increments, which each sit
alone in front of a register. The widest logic cones are the 64-slot table read multiplexers
(six 2:1 levels) and the 16:1 byte multiplexers of the funnel shifts, each behind at most a
4-bit subtraction. The data AW commit takes the burst buffer's whole-burst count from a
register. The completion fields come from the RAM's output (the macro's clock-to-output, or its
hold register) through the record multiplexer into the request register.

Clock gates: each register bank of about 32 bits or more whose enable is a valid or a load
condition has its own ``jice_clk_gate`` (the platform's ICG cell at synthesis) in place of an
enable multiplexer, opened by that condition in the cycle the bank loads, so no cycle is added;
the bank is written without an enable on the gated clock, and its next value has no hold path.
Gated banks, with their gate counts (R, the gates of a RAM wrapper of rows of 8 bits or more: 1
for the hold register of its macro grid, or in flops one per row and one for its read register;
a FIFO of 16 entries or fewer has one per entry):

========================  ===================================================================
Clock gates               Bank
========================  ===================================================================
SegFifoDepth or R + 3     address generator: segment FIFO (SegFifoDepth entries of 64 bits;
                          ``jice_fifo`` up to 16 entries, else ``jice_ram_fifo``: R for its
                          RAM wrapper, 3 for its output stage)
1                         segment-length stage segment (address, length, slot: 71 bits, opened by the
                          segment take)
1                         split stage burst position (two page numbers, burst index, bursts left:
                          86 bits, opened by a segment load or a burst step)
2                         data path: output block FIFO (2 entries), one per entry
1                         carry word (``cur_q``)
2                         beat FIFO (data and strobes, 2 entries)
R                         burst buffer RAM (BufBeats x (DataWidth + DataWidth / 8 + 1) bits)
3                         burst buffer read FIFO (3 entries)
1                         short-write window register (``win_data_q``, ``win_strb_q``, address)
2                         short-write beat FIFO (2 entries)
WdmaJobs                  job table: tag fields and segment count of each slot (58 bits,
                          opened by the acceptance into that slot)
WdmaJobs                  event fields of each slot (36 bits, opened by the completion stage of that
                          slot)
R                         completion-field RAM (WdmaJobs x 100 bits at zonal-gateway, 98 at
                          body-controller)
JresDepth                 job result FIFO (JresDepth entries)
1                         short-write request register (``short_req_q``)
1                         completion event register (``evt_q``, opened by a completion's last
                          B)
4                         bus side: AW and W spill registers (``jice_spill_reg``), one per
                          entry
MaxWriteBursts or R + 3   B-record FIFO (MaxWriteBursts entries of 9 bits, ``jice_ram_fifo``:
                          its flop build up to 16 entries, else R + 3 as above)
========================  ===================================================================

In all 19 + 2 x WdmaJobs + JresDepth plus those of the segment FIFO, the burst buffer, the
completion-field RAM and the B-record FIFO. Zonal-gateway with ``JICE_ASAP7_MACROS``: 19 + 128 +
16 + 36 (segment FIFO: a 2,048-bit RAM in flops, 33, and 3) + 1 (burst buffer on macros) + 1
(completion fields on macros) + 68 (B-record FIFO: a 576-bit RAM in flops, 65, and 3) = 269;
body-controller (every array in flops): 19 + 32 + 8 + 8 + 33 + 17 + 16 = 133. ``wdma_macro``
checks the count of ICG cell models below the unit against this table. The result status and
detail tables (16 bits a slot), the command FIFOs and the W-order FIFO (under 32 bits an entry,
or outside this list: the AW command FIFO entries are 55 bits), the split stage's segment offsets
(23 bits) and the control state stay on ``clk_i``. ``test_en_i`` opens every gate for scan.

Assertions
==========

``jice_wdma_axi`` checks the AXI4 write rules: AW and W payload stable while valid and not
ready, AWLEN at most 15, AWSIZE, INCR, AWID 0, beat-aligned AW, no 4 KiB crossing, W beats per
burst equal AWLEN + 1 with WLAST on the last, strobes non-zero and contiguous per beat, full on
inner beats, reaching the top lane on a first beat and lane 0 on a last beat of a multi-beat
burst, a W beat offered while an accepted AW waits for its burst, no B without an outstanding AW
of ID 0 (``BStale_A``), a record for every B taken. ``jice_wdma_wbuf`` checks the read and write
pointers against the fill count, the read FIFO never overflowing, and that a data burst is
committed only when it is whole in the buffer.
The other modules check their input contracts (stable payloads, byte counts, segment counts,
job ends on word boundaries), burst properties at the source (no page crossing, ordered
offsets), the pointer order ``e <= c <= t <= ag <= alloc`` within one lap, the data-burst
credit bounds, that data and tag B responses belong to live jobs and completion Bs to the oldest
job, that a completion is requested only with ``data_b_done`` and ``tag_b_done`` set, that no data B
arrives for a job whose tag was requested (``TagAfterDataB_A``), the completion-field RAM read
only for an accepted job and never at the address written in the same cycle, and ``idle_o``.

Verification status
===================

The unit testbench (``dv/unit/wdma``, ``wdma_bc``, ``wdma/cpl_page``, ``wdma_bc/cpl_page``, and
``wdma_macro`` with the RAMs on the platform's register-file models) is written from this
specification and the architecture specification, apart from the RTL: offsets, segment counts,
tags and records at page ends, every result status, long jobs, injected write errors on every
kind, random traffic, reset under traffic, and:

* whole-burst AW: the testbench's AXI checker requires a W beat in every cycle while an
  accepted AW waits for its burst, and the write slave requires every data byte of a burst to
  have been accepted at ``oblk_i`` before the burst's AW became valid;
* tag rule: jobs whose data writes all fail, each job result given only after the design has
  taken an error response of its data; and jobs whose last data write alone fails, with write
  responses 150 to 300 cycles late and the job result given with the data (phase ``tag_last``):
  no tag written, ST_WR_ERR; in every phase, the write slave fails on a tag AW that comes before
  the B of every data burst of its job or after a data error response, and checks that the
  whole tag is written when no data write of the job failed;
* small jobs (phase ``small``): 400 jobs of 64 bytes with 16-byte tags, AW and W always ready,
  inputs always valid, 50-cycle write responses; the cycles per job from the first input to the
  last completion event must be at most 10 at zonal-gateway (the requirements' look-aside
  small-job rate; reported only at body-controller);
* a reset of the design alone while write responses are due (the slave keeps them and answers,
  and drops its half-written bursts): every response after the reset dropped and counted on
  ``stale_rsp_o``, later jobs correct.
* MAC writes of AES-CMAC jobs (phase ``mac``): write jobs without output whose MAC of every
  length 1 to 16 is written at every offset of a 16-byte block, across a 4 KiB boundary and at a
  page's end, back to back, with verify jobs (no MAC write, ST_OK and ST_AUTH_FAIL) and a job
  whose result is an error (no MAC written) between them; the random phase mixes such jobs in
  (one in ten, MAC lengths 1 to 16). Passed in ``wdma`` and ``wdma_bc``, with the cpl_page runs;
  ``wdma_macro`` was not run after this phase was added.

The benchmark (4 jobs of 16,384 to 65,535 bytes with tags and records, AW and W always ready,
inputs always valid, 50-cycle write responses) gives 0.992 W beats per cycle at zonal-gateway
and 0.996 at body-controller, as before the burst buffer; the least lag from a block to its
burst's AW is 5 cycles. A throwaway smoke bench outside the repository measured earlier 64-byte
jobs at one per 7 cycles with a 50-cycle write response latency (zonal-gateway), before the
burst buffer (which adds 3 cycles of latency per job, not rate); it is not part of the test
suite.

On the RTL with the clock gates and RAM FIFOs above: ``wdma``, ``wdma_bc`` and ``wdma_macro``
(the RAMs on the register-file models and every clock gate on the ICG cell model, 163 ICG
instances below the unit at zonal-gateway before the RAM wrappers' and RAM FIFOs' gates) pass;
with them and the exact count, ``wdma``, ``wdma_bc`` and ``wdma_macro`` pass, the last with 269
ICG cell models below the unit as the clock-gate table gives. With the tag waiting for its job's
data responses (and the 16-entry result FIFO), the benchmark gives 0.985 W beats per cycle at
zonal-gateway (7,180 beats in 7,290 cycles) and 0.992 at body-controller: the measured span
now ends with the last job's tag and completion beats, one write response round trip after its
data. The small-job phase gives 8.88 cycles per job at zonal-gateway (8.86 run alone, 8.81 in
``wdma_macro``) and 15.83 at body-controller; a copy of the RTL without the wait (``build/``
only), run alone at zonal-gateway, gives 8.88, so the wait costs no rate there. At the top
level (the rest of the engine as it stood), the test ``top_perf`` of ``make perf`` at
zonal-gateway reports 0.969 output beats per cycle on 4 KiB AES-256 jobs (target 0.92) and 9.266
cycles per job with the key changing on every job (target 10), against 0.969 and 9.227 before
the wait, and ``lookaside_tag_aw_after_last_output_w`` 7 cycles worst and mean (it was -7: the
tag AW used to leave before the job's last data beat); ``top_perf_bc``, ``top_errors`` and
``top_errors_bc`` pass. Yosys (``read_slang``, ``proc``, ``memory -nomap``), run before the
result FIFO was deepened (it is gated registers, not a memory), lists the memories of section
"Parameters". Not run: synthesis to ASAP7 cells and timing, formal proofs, scan
(``test_en_i`` high) in simulation.

Known limitations
=================

* The unit pairs output blocks with jobs by byte count only (see Inputs).
* A job holds a table slot from acceptance to its completion event, three write response round
  trips for a job with a tag; with write response latencies far above 50 cycles the job table
  and the job result FIFO (JresDepth results waiting for their data responses), not the bus,
  limit the rate of small jobs.
* AWCACHE, AWLOCK and AWQOS are constants driven by ``jice_top`` (not in ``jice_axi_ax_t``).
  AWPROT is the Q_PROT register of the job's queue (``jice_axi_ax_t.prot``): the job tracker
  captures ``qprot_i[qid]`` into the job's slot at acceptance (three flops per slot, clocked
  with the slot's other fields) and ``jice_wdma_axi`` drives every AW of the slot, data, tag
  and completion, with it (``slot_prot_i[seq]``). Q_PROT changes only while its queue is idle,
  so every write of a job carries the value the queue had when the job was posted; checked by
  ``top_secure`` and ``top_secure_bc`` against each queue's Q_PROT.
