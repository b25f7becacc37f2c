======================================
Read DMA (jice_rdma) microarchitecture
======================================

``jice_rdma`` is the AXI4 read engine of Jerez-ICE. It takes read segments (``jice_rd_req_t``:
address, 1..65535 bytes, client, user, last) from the requester arbiter in ``jice_top``, reads
them over AR/R with up to ``MaxBursts`` ID-tagged bursts outstanding, puts the beats back in
request order in a reorder buffer and packs the bytes of each stream into full bus words
(``jice_rd_data_t``). The port list is the one of the architecture specification, section "Unit
ports", with one more output, ``stale_rsp_o`` (one pulse per dropped R beat, section "Reset and
stale responses"), which ``jice_top`` connects to the register file's BUS_STALE counter.
Sources: ``rtl/dma/jice_rdma*.sv``, file list ``rtl/dma/rdma.f`` (which also carries
``jice_dma_pkg.sv``, the address helpers shared with the write DMA).

Parameters
==========

Every module of the unit takes the configuration parameter ``Cfg`` (``jice_cfg_t``); the names
below are the module constants taken from its fields.

============  ==================  ==================================  =============  ===========
Name          Field of Cfg        Meaning                             zonal-gateway  body-ctrl.
============  ==================  ==================================  =============  ===========
MaxBursts     MaxReadBursts       outstanding bursts, one ARID each   16             4
RobDepth      RobBeats,           reorder buffer depth in beats       256            64
              MaxReadBursts       (see below)
DataWidth     DataWidth           bus and word bits                   128            64
============  ==================  ==================================  =============  ===========

``RobDepth`` is the larger of ``Cfg.RobBeats`` and MaxBursts x 16 beats rounded up to a power of
two, so that the beat credit lets every one of the MaxBursts bus IDs carry a full 16-beat burst
at once: ``Cfg.RobBeats`` is the least depth. At zonal-gateway (RobBeats 128, 16 bursts) the
buffer is 256 beats; with 128 the credit allowed eight 16-beat bursts outstanding and held the
read rate to 0.59 words per cycle at a 200-cycle read latency (section "Throughput"). At
body-controller (4 bursts) and at the mid-range configuration of the integration specification
(8 bursts, RobBeats 64: 128 beats) the rule gives 64 and 128 beats.

ARPROT is the Q_PROT register of the read's queue: every request carries its queue
(``jice_rd_req_t.qid``: the descriptor ring's for descriptor and list reads, the job's for the
IV, AAD, text and expected-tag reads), the splitter registers ``qprot_i[qid]`` with the segment
and puts it on each burst command (``jice_rdma_cmd_t.prot``), and the AR issue drives it.
Q_PROT changes only while its queue is idle; ``top_secure`` and ``top_secure_bc`` check every
AR against the Q_PROT of the queue that owns the address. ARCACHE, ARLOCK and ARQOS are
constants of ``jice_top``.

Elaboration checks: Cfg.MaxReadBursts in 1..16 and at most 2^IdWidth; Cfg.RobBeats a power of
two and at least one maximum burst (16 beats); RobDepth a power of two covering MaxBursts full
bursts; Cfg.DataWidth 64 or 128.

Structure
=========

The address generator is apart from the data path and joined to it by a command FIFO::

   req_i -> request spill -> jice_rdma_split -> command FIFO -> jice_rdma_rob ------> ar_o
            (page + 1)        segment registers   (2 bursts)      allocation, AR spill
                              one burst/cycle                     slot table (2 x MaxBursts)
   r_i  ------------------------------------------------------>  R register -> ROB RAM write
                                                                  drain -> ROB RAM read
                                                                  -> beat FIFO (3 entries)
   data_o <- jice_rdma_pack (carry register, byte rotate, output register) <-+

=================  ==========================================================================
Module             Function
=================  ==========================================================================
jice_rdma          request spill register, command FIFO, wiring, idle, port assertions
jice_rdma_split    splits segments into INCR bursts of full beats (16 beats, 4 KiB)
jice_rdma_rob      slot and credit allocation, AR issue, R write, in-order drain, beat FIFO
jice_rdma_pack     gather realignment of the beats of a stream into packed words
jice_rdma_pkg      internal type of the registered segment
jice_rdma_types    internal types declared from Cfg (``jice_rdma_types.svh``): burst command,
                   slot attributes, beat
jice_dma_pkg       page widths, bus-width functions of a Cfg, page-crossing check (shared with
                   the write DMA); beat offset, burst length and byte mask are local functions of
                   the modules that use them
=================  ==========================================================================

Pipeline
========

Every stage boundary is a register. The cycle numbers are for a request accepted in cycle 0,
an AR accepted at once and the first R beat ``L`` cycles after the AR handshake::

   cycle  0      req handshake into the request spill register
   cycle  1      splitter loads the segment (beats, first/last byte, first beat address)
   cycle  2      splitter emits burst 0 into the command FIFO
   cycle  3      allocation: slot, buffer positions, ARID; burst into the AR spill register
   cycle  4      ar_valid_o (AR handshake)
   cycle  4+L    first R beat on r_i, into the R register
   cycle  5+L    buffer RAM write at slot base + beats received; slot counter + 1
   cycle  6+L    head slot has the beat: buffer RAM read
   cycle  7+L    RAM data and beat attributes into the beat FIFO
   cycle  8+L    packer merges the beat; word into the output register
   cycle  9+L    data_valid_o

Request to first word is therefore 9 + L cycles (the unit benchmark counts 60 from the cycle
the request is driven, section "Throughput"),
R beat to its word 5 cycles. A stream whose first word needs bytes of two beats (a start
address not on a beat boundary) gives its first word one cycle later. The splitter loads the
next segment in the cycle that emits the last burst of the current one, so segments of one
burst each still give one burst per cycle.

Splitter
========

On load, the splitter computes from the segment's address ``A`` and length ``n`` the offset of
the last byte from the first beat, ``end = A[off] + n - 1`` (a 17-bit add): the segment covers
``(end >> log2(DataBytes)) + 1`` beats, the first beat's valid bytes start at ``lo = A[off]``
and the last beat's end at ``hi = end[off]``. No divide or modulo is used.

Each cycle with a segment loaded and room in the command FIFO it emits one burst of
``min(16, beats to the page end, beats left)`` beats at the current beat address. The beats to
the page end, minus one, are the complement of the beat index within the page, so the length is
two small compares. ``lo`` travels only with the first burst of a segment and ``hi`` only with
the last (other bursts carry 0 and DataBytes - 1); the last burst of a segment with ``last``
carries ``stream_last``.

The next address is the beat index plus the burst length (an add of 8 or 9 bits within the
page); its carry selects the precomputed page number plus one (``page_inc_q``) instead of an add
over the 36 page bits. ``page_inc_q`` is recomputed from the page register every cycle and, on
load, comes from the request spill register, where the increment of the request's page is
computed on the way in. It is stale only in the cycle after a page change, and a burst then
cannot reach the next page (16 beats against a page of 256 or 512 beats); an assertion checks
it.

ID use and allocation
=====================

Bursts take two resources. A burst slot (2 x MaxBursts of them) is an entry of the slot table,
taken in circular order; an ARID (MaxBursts of them) is the lowest free bus ID. The reorder
buffer positions of a burst (``len + 1`` consecutive positions, circular, RobDepth a power of
two) are taken from the allocation pointer at the same time. All three are reserved in the cycle
the burst enters the AR spill register, and only when

* a slot is free (``out_cnt < 2 x MaxBursts``),
* an ARID is free, and
* the free-beat credit covers the whole burst (``rob_free >= len + 1``).

The head burst always drains first, so slots and positions free in the order they were taken:
neither needs a free list or a search. A slot is released when its last beat is read from the
buffer. The ARID is released as soon as the burst's last beat has arrived (an ID table maps each
ID to its slot), so bursts whose data waits in the buffer for the drain do not hold bus IDs and
the bus keeps MaxBursts reads outstanding while the consumers catch up; an ID never carries two
bursts at once, so the AXI4 ordering within an ID never matters. The beat credit is returned one
beat at a time, one cycle after the beat's read (this keeps the drain decision off the credit
adder).

The slot table holds per slot: the buffer position of the first beat, the burst attributes
(length, ``lo``, ``hi``, ``stream_last``, client, user), the count of beats received and a flag
"expects beats". Per ID the unit keeps "in use" (set at allocation, which picks only IDs not in
use) and "waiting" (set at the AR handshake, when the burst leaves the spill register): only a
waiting ID takes R beats. Both clear when the burst's last beat arrives, which is always after
its AR handshake.

R path and reorder buffer
=========================

``r_ready_o`` is constant 1: every beat of an issued burst has its position reserved. R beats
in any ID order, interleaved or not, are registered and written at ``base[RID] +
received[RID]``. An error beat (RRESP SLVERR or DECERR) is written as zeros, with its error flag
in a second 1-bit RAM at the same position. A beat whose ID is not waiting (an ID at or above
MaxBursts, an ID whose burst has all its beats, or any beat after a reset of the engine alone)
is dropped (section "Reset and stale responses"), so that it cannot overwrite another burst's
data.

The buffer is one ``jice_ram_2p`` of RobDepth x DataWidth (256 x 128 bits, 32,768 bits, at
zonal-gateway: over 4,096 bits, so it maps to a grid of four fakeregfile_128x64 macros, two rows
of two; 64 x 64 bits at body-controller, 4,096 bits, flops) plus a RobDepth x 1 error RAM
(flops). The slot table (2 x MaxBursts entries of 37 bits at zonal-gateway, 1,184 bits: buffer
base and burst attributes, one clock gate per slot; the received counts and flags on ``clk_i``)
and the per-ID registers are flops; no other array of the unit comes near 4,096 bits. The
memories that Yosys infers from the unit at zonal-gateway (``read_slang``, ``proc``, ``memory
-nomap``, without the macro mapping) are the buffer (32,768 bits) and the error flags (256), both
inside ``jice_ram_2p``, and the ID-to-slot table (16 x 5 bits); every FIFO of the unit has at most
three entries. A position is read
only in a cycle after its write (the received count shows the beat only then) and rewritten only
after its read, so the old-data behaviour of a same-address read and write never shows. One
write and one read per cycle sustain one beat per cycle in and out.

The head burst's next beat is read as soon as the head slot has received it (beats of one ID
arrive in order, so "received count > next beat index" is the presence test); the head does not
wait for the whole burst. The RAM read has one cycle of latency, so a read is issued only while
the 3-entry beat FIFO behind the RAM has room for it and for the read in flight. This condition
does not look at the FIFO's output handshake, and three entries keep one beat per cycle.

Packer
======

The packer holds a carry register of ``cnt`` bytes (0..DataBytes-1) at byte positions
``0..cnt-1``. For a beat with valid bytes ``lo..hi`` (``n = hi - lo + 1``):

1. the bytes outside ``lo..hi`` are masked to zero;
2. the beat is rotated towards higher positions by ``cnt - lo`` bytes (modulo DataBytes, a
   log-depth byte rotator), so byte ``lo`` lands on position ``cnt``;
3. positions below ``cnt`` take the carry, positions from ``cnt`` up take the rotated beat;
4. if ``cnt + n >= DataBytes`` the full word leaves and the rotated beat becomes the carry with
   ``cnt + n - DataBytes`` bytes (the bytes that wrapped to positions 0 and up); otherwise the
   merged word becomes the carry.

On the stream's last beat the remaining bytes leave with ``last`` and ``nbytes`` below
DataBytes. If they do not fit in the word that leaves with that beat, the packer takes one more
cycle to send them and holds its input meanwhile: at most one cycle per stream. Bytes above
``nbytes`` are zero (the mask before the rotation leaves zeros there). Segments join at any
byte: the packer sees only beats with byte ranges and the stream's last beat, not segment
boundaries. ``client`` and ``user`` of a word are those of the beat that completes it
(requesters keep them constant within a stream).

Error handling
==============

A beat with SLVERR or DECERR delivers zeros in place of its bytes and sets ``err`` on every
output word that holds at least one of its bytes (the word being completed and, through a carry
error flag, the next word if the beat's bytes wrap into it). The stream keeps its length and
``last``, so the consumer counts bytes as usual and turns ``err`` into ST_RD_ERR for the job.
Only the words of the owning stream are marked; the engine takes further requests as before.

Protocol violations are assertion failures and are not recovered: RLAST on a beat other than
the burst's last (or missing on it), a zero-length request. An R beat with no burst waiting for
it is dropped and counted (next section).

Reset and stale responses
=========================

A reset of the engine alone (``rst_ni`` while the interconnect keeps running) forgets every
burst, but the interconnect may still return beats of bursts issued before it. ``r_ready_o`` is
high in reset too, so such beats are taken and lost while the engine is in reset. After the
reset every ID is free and none is waiting, so each beat that arrives is dropped before the
buffer: it writes no position, moves no count and frees no ID. Each dropped beat pulses
``stale_rsp_o`` for one cycle (a register, two cycles after the beat), for the BUS_STALE counter
of the register file, and fails the assertion ``RStale_A`` in simulation (such a beat breaks the
integration rule).

A beat can be told from a beat of a new burst only by its ID, and IDs are taken again from the
lowest after a reset. The integration specification, section "Clocks and resets", therefore
requires that every response of a burst issued before the reset reaches the engine before it
issues a new AR. A beat that arrived later, on an ID that a new burst uses again, would be taken
for the new burst's data: the rule excludes it, the engine cannot tell it.

Throughput
==========

One burst per cycle into AR, one R beat per cycle into the buffer, one beat per cycle out of
the buffer and one word per cycle out of the packer. The credit loop of a beat runs from
allocation to one cycle after its read: 1 (AR spill) + L + 1 (R register) + 1 (write to read)
+ 1 (credit return) cycles for a burst's first beat, up to 15 more for its last. One beat per
cycle therefore needs about L + 20 beats of credit and (L + 18) / 16 bus IDs for 16-beat bursts:
at zonal-gateway the 256-beat buffer and 16 IDs cover read latencies up to about 230 cycles
(with 128 beats, up to about 110). Bursts shorter than 16 beats (4-beat descriptor reads, short
segments, page ends) are bounded by the 16 IDs: 16 bursts per about L + beats + 4 cycles.

Body-controller (4 IDs, 64 beats) is bounded by its parameters: 4 bursts of 16 beats per about
L + 20 cycles.

The unit benchmark (``dv/unit/rdma``, ``dv/unit/rdma_bc``: one 65,536-byte aligned stream in four
segments, fixed read latency, AR, R and data always ready, in-order R) reports words per cycle
from the first to the last word and the most bursts outstanding on the bus:

==============  =====================  =====================  =====================
Read latency    zonal-gateway          zonal-gateway,         body-controller
                                       RobBeats as depth
                                       (128, before)
==============  =====================  =====================  =====================
50 cycles       1.000, 16 outstanding  1.000, 8 outstanding   0.915, 4 outstanding
100 cycles      1.000, 16 outstanding  1.000, 8 outstanding   0.535, 4 outstanding
200 cycles      1.000, 16 outstanding  0.590, 8 outstanding   0.293, 4 outstanding
==============  =====================  =====================  =====================

The first word leaves 60, 110 and 210 cycles after the request. The middle column was measured
with the same benchmark on the design before the depth rule (a copy of it outside the
repository); the test requires MaxReadBursts outstanding bursts at every latency and, at
zonal-gateway, at least 0.95 words per cycle.

Timing (500 MHz)
================

Register boundaries: request spill, splitter segment registers, command FIFO, AR spill, R
register, buffer RAM (write and read), beat FIFO, packer output register. The deepest logic
cones, by construction:

* splitter: burst length (compares on the beat index and the 13- or 14-bit beats left), then
  the in-page add and the beats-left subtract; the page number only selects between two
  registers;
* allocation: a compare of the 4-bit length against the 9-bit credit into the AR spill's input
  valid and the slot table write enables;
* R write: a MaxBursts:1 mux of the slot base and received count and an 8-bit add into the RAM
  write address (the "waiting" flag of the beat's ID, a 16:1 mux, decides the write enable);
* drain: a MaxBursts:1 mux of the received count and a 5-bit compare into the RAM read enable;
  the credit adder takes the registered read;
* packer: a 4-bit subtract into a 4-level byte rotator and a merge mux into the carry and output
  registers.

The two increments of the 36-bit page number (the request's page on the way into the spill
register, the page register into ``page_inc_q``) run register to register with nothing in
series. ``data_ready_i`` reaches the packer's output enable and input ready and the beat FIFO's
pop; ``ar_ready_i`` and ``req_valid_i`` end in spill registers.

Clock gates: each register bank of about 32 bits or more whose enable is a valid or a load
condition has its own ``jice_clk_gate`` (the platform's ICG cell at synthesis) in place of an
enable multiplexer, opened by that condition in the cycle the bank loads, so no cycle is added;
the bank is written without an enable on the gated clock. Gated banks, with their gate counts:

====================  ====================================================================
Clock gates           Bank
====================  ====================================================================
2                     request spill register (``jice_spill_reg``), one per entry
1                     splitter segment registers (76 bits, opened by a load or a burst)
1                     splitter page increment (``page_inc_q``, 36 bits, opened while a
                      segment is loaded)
2                     command FIFO (``jice_fifo``, 2 entries), one per entry
2                     AR spill register (address, length, ID: 65 bits), one per entry
2 x MaxBursts         base and attributes of each burst slot (37 bits, opened by the
                      allocation into it), one per slot
1                     R register (``r_q``, opened by ``r_valid_i``)
3                     beat FIFO behind the buffer RAM (3 entries), one per entry
2                     packer carry (``carry_q``) and output register (``out_q``)
1 or RobDepth + 1     reorder buffer RAM (``jice_ram_2p``): 1 for the hold register of its
                      macro grid, or in flops RobDepth + 1, one per row and one for the read
                      register
====================  ====================================================================

In all 14 + 2 x MaxBursts plus the reorder buffer's: 47 at zonal-gateway with
``JICE_ASAP7_MACROS`` (the buffer on four register-file macros), 303 with the buffer in flops;
body-controller 87 (the buffer of 64 x 64 bits is in flops in both mappings). The error-flag RAM
(1 bit a row), the beat attributes of the read in flight (``rd_meta_q``, under 32 bits), the
per-slot counts, the per-ID registers and the other control state stay on ``clk_i`` with
enables. ``test_en_i`` opens every gate for scan. ``rdma_macro`` checks the count of ICG cell
models below the unit against this table.

Assertions
==========

AXI4 (in ``jice_rdma_rob``): AR payload stable while valid and not ready, no 4 KiB crossing,
ARLEN <= 15, ARSIZE = log2(DataBytes), INCR, beat-aligned ARADDR, ARID below MaxBursts,
outstanding slots <= MaxBursts, an accepted AR on an ID in use and not yet waiting, a waiting ID
only while in use, R only for a waiting ID (``RStale_A``; a stale beat is dropped), RLAST
exactly on the last beat. Credits and FIFOs: free-beat credit never above RobDepth, allocation
within the credit, reads only against used credit, allocation and drain pointers consistent with
the credit, slot count consistent with the slot pointers, no slot allocated while it expects
beats, beat FIFO never pushed when full, one-hot slot selects. Splitter: no page crossing,
aligned bursts, ``page_inc_q`` valid when used. Packer: beat ranges, ``nbytes`` in range, every
word but a stream's last full. Ports: zero-length requests, request and data payload stability,
R always ready.

Verification status
===================

Run with the RTL: Verilator ``--lint-only -Wall`` and slang on both configurations, Yosys
``read_slang; hierarchy; proc; check -assert`` on both configurations, and a smoke bench outside
the repository (unaligned multi-segment streams, random latency and out-of-order return across
IDs with beat interleaving, backpressure on AR and data, error beats) on several seeds per
configuration. The unit testbench (``dv/unit/rdma``, ``rdma_bc``, and ``rdma_macro`` with the
reorder buffer on the platform's register-file models) is written separately from the design:
offsets, lengths, page ends, gathers, error beats on every burst position, random traffic,
reset under traffic, a reset of the design alone with bursts outstanding (every later beat
dropped and counted on ``stale_rsp_o``, streams after it correct), and the benchmark above.
On the RTL with the clock gates above (before the reorder buffer's hold register was gated):
``rdma``, ``rdma_bc`` and ``rdma_macro`` (the buffer on the register-file models and every clock
gate on the ICG cell model, 46 ICG instances below the unit at zonal-gateway) pass, each with the
200-cycle benchmark reaching MaxReadBursts outstanding bursts (16 at zonal-gateway). With the
gated RAM wrappers and the exact count: ``rdma``, ``rdma_bc`` and ``rdma_macro`` pass, the last
with 47 ICG cell models below the unit as the clock-gate table gives; a copy of the RTL with the
command FIFO built with ``ClockGate = 0`` failed ``rdma_macro`` (45 against 47). Yosys
(``read_slang``, ``proc``, ``memory -nomap``) lists the memories of section "R path and reorder
buffer". Not run: synthesis to ASAP7 cells and timing, formal proofs, scan (``test_en_i`` high) in
simulation.
