==============================
Cycle budget of the targets
==============================

The four zonal-gateway targets of the requirements, counted per job against a memory with a
50-cycle read latency, a 128-bit bus, q = 4, L = 4 and the AES-256 pipeline latency of
``jice_aes`` (LA = 56 cycles: 14 rounds of four stages, the initial AddRoundKey folded into the
first stage; "AES pipeline" gives the latency of every key-size set). The measured figures are
printed by ``make perf`` (``PERF`` lines) and listed in the README; a missed target stands in
"Known issues".

Resources per job
=================

"Slot" is one of the 16 read IDs (outstanding bursts); an ID is held from AR issue until the
burst's last beat arrives, about 50 + beats cycles against the 50-cycle memory model (the ID is
free before the data drains from the reorder buffer). Items are the crypto core's
input slots (one per cycle).

============================  =========================  ==========================
Per job                       4 KiB text, 32 B AAD       64 B text, 16 B AAD
============================  =========================  ==========================
R beats: descriptor           4                          4
R beats: AAD + text           2 + 256                    1 + 4
R beats: total                262                        9
Read bursts                   0.25 (descriptor, 4 per    0.25 + 1 + 1 = 2.25
                              burst) + 1 + 16 = 17.25
Slot-cycles held              17.25 x ~65 = 1,121        2.25 x ~53 = 119
Items (J0, AAD, TEXT, LEN)    1 + 2 + 256 + 1 = 260      1 + 1 + 4 + 1 = 7
W beats (data, tag, cpl)      256 + 1 + 1 = 258          4 + 1 + 1 = 6
AW bursts                     16 + 1 + 1 = 18            3
GHASH blocks                  2 + 256 + 1 = 259          1 + 4 + 1 = 6
============================  =========================  ==========================

Target 1: 0.92 output beats per cycle (AES-256, 4 KiB jobs, 32 B AAD)
=====================================================================

The busiest resource is the R channel with 262 beats per job; the crypto core needs 260 item
cycles and the W channel 258 beats. With jobs overlapped (the formatter issues the next job's
reads while the current job streams, the GHASH accumulator sets ping-pong, the write DMA tracks
several jobs) a job costs about 262 cycles for 256 output beats: 256 / 262 = 0.977 beats per
cycle, above 0.92. Reads in flight: one 16-beat burst per 16 cycles, each held about 66 cycles,
so about 4 slots and 66 beats of the 256-beat reorder buffer: the bandwidth-delay product
(50 cycles at one beat per cycle) fits.

Target 2: one 64 B job (16 B AAD) per 10 cycles, key change on every job, eight queues
======================================================================================

Per job the R channel carries 9 beats and the crypto core 7 items: both fit in 10 cycles. Reads
in flight: 2.25 bursts per job held about 53 cycles each give 11.9 slots of 16.

Two design decisions come from this budget:

* The IV of up to 16 bytes sits in the descriptor (words 6 and 7). With an IV pointer the job
  needs 10 R beats (the whole budget) and 3.25 bursts, 3.25 x 53 / 10 = 17 slots: over 16.
* Descriptors are prefetched four per burst (one 256-byte read). One burst per descriptor gives
  3 bursts per job, 3 x 53 / 10 = 15.9 slots: all 16, with no margin.

Three more decisions came from measuring this target (``make perf``, probe of the stream
handshakes): the read DMA frees a bus ID when the burst's last beat arrives, not when its data
has drained from the reorder buffer (bursts waiting for the formatter held all 16 IDs); the
formatter buffers its context requests for every job it holds (a two-entry FIFO stopped its
intake behind the context path); and it buffers the AAD, text and tag blocks of the read stream
(sixteen blocks behind the block assembler), so the cycles it spends on J0 and LEN items do not
stop the shared read stream and the IV blocks of the following jobs reach its IV-hash sequencer.

IVs other than 96 bits: the formatter's IV-hash sequencer takes the context responses and sends
the IV hashes up to four jobs ahead of its item generator ("Job formatter", section "Timing and
throughput"), so a 64-byte job with a 1- to 16-byte IV in the descriptor costs what a 96-bit-IV
job costs (9 R beats, 2 more lent GHASH slots in a multiplier that has 10 slots per job); an IV
read through its pointer adds ceil(IV_LEN / 16) R beats, 13 for a 64-byte IV, which then bound
the job rate to 13 cycles (the budget of this target assumes the IV in the descriptor, as
above).

The key changes on every job at no cost: the context (key and H powers) is read once per job by the
formatter's request side ahead of the job's data, each AES block carries its own key through the
pipeline, and the H powers of each job are written once into the crypto core's table by job tag and
read by GHASH as the hash's first block issues ("Crypto core", section "H powers by reference"). The
core takes one item per cycle for any job length: GMAC-only and empty jobs back to back run at 2.53
cycles per job for 2.52 items per job in ``dv/unit/core`` (one job per 6 cycles behind the H-power
FIFO before); in the engine the context store answers one formatter read per cycle, and
``top_perf`` measured 5.295 cycles per empty job and 8.266 per GMAC-only job with 64 bytes of AAD
(INFO lines, eight queues; 5.304 and 8.193 when the store answered one read per 3 cycles): the rate
of those jobs is set before the core and after the store, in the formatter or behind it. Jobs
in flight: a job tag is held from the formatter's read issue to the job result, through the read
latency, the items, the AES pipeline and GHASH, about 125 to 135 cycles, so about 13 tags at one job
per 10 cycles. With 16 tags the queueing around that mean held the rate at 11.8 cycles per job
(``make perf`` with MaxJobs = 16); zonal-gateway therefore has 32 tags (MaxJobs); the write DMA
keeps more jobs (data written, responses pending): its job table holds 2 x MaxJobs jobs. Each queue,
served once per 80 cycles with weight 1, holds four prefetched descriptors, which cover far more
than the 50-cycle fetch.

Target 3: inline, 72 cycles from the first ingress beat to the first egress beat (AES-256)
==========================================================================================

The budget and the structure that sets it are in the inline port specification ("Inline stream
port", sections "Latency and priority" and "Microarchitecture") and the crypto core's ("Crypto
core", section "Inline slots"): context read, the frame's first beat into the assembler with the
context response at cycle 3, J0 riding the frame's first AAD slot into the crypto core at cycle 5,
and the egress holding a frame's first beat until its tail (ICV, status) is sure to be ready, 67
cycles after the J0 slot. The bound is kept for every protected frame of any stream because the
intake takes a protected first beat only when its horizons, counted exactly from the beats taken,
give the window free for it 3 cycles later (the earlier frames' data blocks and LEN slots, the
context store's frame-start spacing of 4 cycles) and the egress free of the earlier frames when
its first beat is released 72 cycles after it; the crypto core holds an inline entry and H-power
set for every frame the port can hold, so no J0 slot waits for a credit. ``top_inline_latency``
(``make test``) checks every protected frame of back-to-back streams of short, mixed and random
frames, with validated frames among them: 72 at most. Measured by ``make perf``
(README, "Measured results"): 72
cycles from the first ingress beat to the first egress beat of a protected AES-256 frame, idle and
under look-aside AES-256 saturation, against the target of 72: met, with no cycle to spare (73
before the hold followed the crypto core's shorter result latency); 79 cycles for a validated frame
(INFO, ``top_perf`` on this RTL).

Back-to-back streams (``make perf``, ``top_perf``, lines ``inline_<dir>_<bytes>b_<key>_*``):
48 frames of 64 bytes or 12 of 1,514 bytes queued at once, the egress always ready, AES-128 and
AES-256, the AES-256 protect streams also under look-aside saturation, on this RTL: protect 64
bytes 6.000 cycles per frame (target 6) and 1,514 bytes 96.000 (target 97), validate 6.000 and
96.000 (targets 6 and 96), the first-beat latency 72 for every frame of every protect stream, idle
and under look-aside saturation (target 72), the ICV 1 cycle after the last payload beat (target
16), the validated frames' first beat 79 (INFO).

What the crypto core contributes, measured by ``dv/unit/core`` (``make test``; zonal-gateway,
look-aside items offered in every cycle): every inline item enters the AES in the cycle it is
offered (strict priority at block granularity, its own credits), also after idle periods that
closed the clock gate (the inline port keeps it open with ``inl_busy_i``); inline TEXT item
taken -> output block valid 57 cycles = LA + 1.

Target 4: the ICV within 16 cycles of the last payload beat
===========================================================

The tail is budgeted in the inline port specification ("Inline stream port", sections "Latency and
priority" and "Microarchitecture"). The crypto core gives the frame result LA + q + L = 64
cycles after the LEN item entered it (AES, the frame's last q - 1 blocks and LEN through the GHASH
look-ahead, the multiplier, the tag unit's output register), which ``dv/unit/core``
(``make test``) measures for every frame of at least q hash blocks with look-aside items
saturating the core; the port's egress hold follows that latency (protect: LA + q + L + 3 = 67
cycles after the J0 slot, the figure of target 3). Measured by ``make perf``
(README, "Measured results"): the egress beat of the last ICV byte follows that of the last
payload byte by 1 cycle, idle and loaded (2 cycles at body-controller).

The look-aside path: LEN taken -> job result LA + q + L + 1 = 65 cycles (pending FIFO one more),
plus the write DMA's tag write.
