==========================
Jerez-ICE architecture
==========================

Jerez-ICE is a multi-context AES-GCM and GMAC engine for AES-128, -192 and -256 keys with a
128-bit datapath that processes one block per cycle. Software posts descriptors to up to eight
rings; the engine reads IV, AAD and text over one AXI4 master, encrypts or decrypts, writes the
output, the tag and a completion record. Keys arrive only over a dedicated key-load port.

This document is the specification of the block: the units and their boundaries, the interfaces
between them, clocks and resets, configuration parameters, and the cycle budget of the
performance targets. The programming model is in ``programming.rst``, the register map in
``registers.rst``, integration in ``integration.rst``, the test plan in ``testplan.rst`` and the
open items in ``known-issues.rst``.

References, cited by title and section throughout the project:

* NIST SP 800-38D, "Recommendation for Block Cipher Modes of Operation: Galois/Counter Mode (GCM)
  and GMAC" (GCM, GHASH, inc32, tag lengths).
* FIPS 197, "Advanced Encryption Standard (AES)" (cipher, key expansion, example vectors).
* "High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications" (q-parallel GHASH in the
  modified Horner form, section on the parallel GHASH; on-the-fly key expansion).
* "A Design of High-Performance AES-GCM Authenticated Encryption Hardware Core in 90 nm CMOS
  Process" (title translated from Vietnamese): fully pipelined AES with four stages per round,
  composite-field S-box, Karatsuba-Ofman multiplier, clock gating.

Block diagram
=============

::

                 APB clock domain          |               core clock domain
   APB4 ---> jice_regs (register file) ====|==== handshake CDC ====> ring registers, doorbells
   irq  <---  interrupt status/enable     |      <==== completion events, indices, errors
                                           |
                              +------------------------------------------------------+
   key-load port ----------> | jice_ctx: context store (1P SRAM), key install,       |
                              |           zeroize, H-power sequencing                 |
                              +------------------------------------------------------+
                                     | ctx read                 | lent AES / GHASH slots
   +-----------+   job, segments  +--v--------+   items      +--v--------------------------+
   | jice_sched|----------------->| jice_fmt  |------------->| jice_gcm_core               |
   | WRR rings,|                  | J0, ctr,  |  AES op, H^i | jice_aes_* pipeline         |
   | prefetch, |<--- rd data -----| padding,  |              | delay FIFO, XOR, masks      |
   | checks    |   (DESC, LIST)   | masks,    |<-- IV hash --| jice_ghash (q lanes, L)     |
   +-----------+                  | len block |              | jice_tag (E(K,J0), compare) |
       |  ^   wjob, dst segments  +-----------+              +-----------------------------+
       |  |                           ^ rd data                   | output blocks | job result
       |  +-- completion events --+   | (IV, AAD, TEXT, TAG)      v               v
       |                          |   |                      +-----------------------------+
       v rd req (arbiter) ----> jice_rdma --- AR/R --------->|         AXI4 master         |
                                                             |                             |
                            jice_wdma <-- data, results ---- |  AW/W/B                     |
                                                             +-----------------------------+
   AXI4-Stream ingress --> jice_inl: sideband, PN, ICV strip --> inline items, H powers to
   AXI4-Stream egress  <-- frame buffer, merge, ICV append  <-- text blocks, frame results of
                           frame start and end: jice_ctx        jice_gcm_core (strict priority)

Units
=====

=================  =========================================================================
Unit (folder)      Function and boundary
=================  =========================================================================
regs               APB4 slave and register file in the APB clock domain. Configuration
                   crosses to the core domain through jice_hs_cdc; completion events and
                   indices cross back. Interrupt status, enable and clear; error capture;
                   PSLVERR on unmapped or illegal accesses. No register returns key or H bits.
sched              Queue scheduler: WRR between rings, prefetch of four descriptors per
                   queue, descriptor checks, gather and scatter list fetch, job issue in
                   one global order to formatter and write DMA.
dma (read)         AXI4 read engine: splitting, 16 outstanding ID-tagged bursts, reorder
                   buffer, gather realignment into packed byte streams.
dma (write)        AXI4 write engine: scatter with strobes, tag and completion writes, response
                   tracking, completion after all data and tag writes of the job are OKAY.
fmt                Job formatter: context read, J0, GHASH(IV) in lent slots, counter blocks,
                   padding, partial-block byte counts, length block, tail powers, job tags.
ctx                Context store on single-port SRAMs (key RAM, PN RAM), key-load port
                   (install, zeroize one, zeroize all), H-power unit sequencing, install
                   interlock, usage policy, the inline port's frame start (transmit PN, start
                   errors) and frame end (replay check).
aes                AES pipeline with on-the-fly key expansion; unrolled (four stages per round)
                   or iterative (one round unit, four blocks interleaved).
ghash              Karatsuba-Ofman GF(2^128) multiplier with L pipeline stages and the q-lane
                   GHASH in the modified Horner form, with two accumulator sets for data hashes
                   (ping-pong) and one for lent IV hashes.
tag                Tag unit: E(K,J0) combine, truncation, constant-time compare, job result.
core               jice_gcm_core: AES, GHASH and tag unit with the delay FIFO, the keystream
                   XOR, credits, the lent-slot arbitration and the inline input (priority over
                   look-aside items) with its own output FIFOs and credits.
inline             jice_inl: AXI4-Stream ingress and egress of MACsec frames, sideband
                   checks, transmit PN, block assembly, egress buffer, ICV append or check,
                   frame start and end requests to the context store, frame counters
                   (``inline.rst``). Its items enter the crypto core ahead of the look-aside
                   items (priority at the core input).
top                jice_top: ports, reset synchronizers, clock gates, unit wiring.
common             Shared cells (FIFO, spill register, RAMs, clock gate, synchronizers, CDC,
                   arbiters, assertion macros).
=================  =========================================================================

Clock and reset domains
=======================

* ``clk_i`` / ``rst_ni``: core clock, 500 MHz target. Everything but the APB side of the register
  file runs on it, including the key-load port and the AXI4 master.
* ``apb_clk_i`` / ``apb_rst_ni``: APB clock, 100 MHz target. The APB4 slave, the register storage
  and ``irq_o``.
* Both resets are active low and asynchronous, and either one resets the whole block: the
  synchronizer of each domain (``jice_rst_sync`` in ``jice_top``: asynchronous assertion,
  synchronous release) takes both, so the two domains always reset together ("Integration",
  section "Clocks and resets").
* The only crossings are in ``jice_regs``, through ``jice_hs_cdc`` (request/acknowledge, four
  phase) and ``jice_sync``.

Configuration parameters
========================

One source serves every configuration. ``jice_top`` and every unit whose logic depends on the
configuration take one parameter, ``Cfg``, of the packed struct type ``jice_cfg_t`` (package
``jice_cfg_pkg``, ``rtl/pkg/jice_cfg_pkg.sv``), and pass it down by name (``.Cfg(Cfg)``). The
package also holds the shipped configurations as named values, ``JiceCfgZonalGateway`` (the
default of every ``Cfg``) and ``JiceCfgBodyController``, and the functions that derive widths
from a configuration (``jice_data_bytes``, ``jice_beat_cnt_width``, ``jice_queue_width``,
``jice_ctx_idx_width``, ``jice_job_tag_width``, ``jice_pow_width``). An integrator may pass any
other value within the legal ranges below; two engines of different configurations elaborate
side by side in one compile (``dv/elab/jice_elab_multi.sv`` does so for ``make lint`` and
``make elab``).

====================  ==================  ================  ===============  ===============
Field of jice_cfg_t   Meaning             Legal range       zonal-gateway    body-controller
====================  ==================  ================  ===============  ===============
DataWidth             AXI4/stream bits    64, 128           128              64
NumQueues             descriptor rings    1..8              8                2
NumContexts           key contexts        1..256            256              16
PrefetchDepth         descriptors/queue   1, 2, 4           4                4
MaxJobs               job tags in flight  4..32, 2^n        32               8
MaxReadBursts         outstanding reads   1..16             16               4
RobBeats              least ROB beats     16..256, 2^n      128              64
AesUnrolled           unrolled/iterative  0, 1              1                0
AesKeySizes           {256,192,128} mask  nonzero           111              101
GhashLanes (q)        GHASH lanes         1..8              4                2
GhashMulStages (L)    multiplier stages   1..q              4                2
InlFrameBytes         inline frame bytes  64..16383         2000             2000
SecureRegs            secure-only regs    0, 1              1                1
====================  ==================  ================  ===============  ===============

``jice_top`` checks every field against its legal range at elaboration
(``JICE_STATIC_ASSERT``; the message names the field), and each unit checks the restrictions it
relies on itself. ``jice_ghash`` rejects L > q: a lane's feedback loop is q cycles long, so the
product of lane i must be back before the next block of lane i enters. The AES unit builds every
nonzero key-size mask in both implementations (``aes.rst``). ``RobBeats`` is the least depth of
the read DMA's reorder buffer: the read DMA sizes it to the larger of ``RobBeats`` and
MaxReadBursts x 16 beats rounded up to a power of two, so that every outstanding burst can be a
full 16-beat burst (256 beats at zonal-gateway, 64 at body-controller; ``rdma.rst``).

``SecureRegs`` = 1 builds the secure-only access of the register map (``registers.rst``,
"Access details"; ``regs.rst``, "Secure-only access"): a non-secure APB access (PPROT[1] = 1)
to a security-relevant register, or to any register of a queue whose Q_PROT makes it secure,
ends with PSLVERR. Both shipped configurations set it: an SoC without a secure world ties
PPROT[1] to 0 and sees no difference, while an SoC with one gets the separation without a
rebuild; the check costs a few gates in the APB decode and one request bit of the crossing.
A one-bit field has no illegal value.

``InlFrameBytes`` is the longest inline frame (ingress bytes) that the inline port's egress
buffer holds whole: the egress buffer and the text buffer take ceil(InlFrameBytes / DataBytes)
beats or more (``inline.rst``, section "Egress"). The default, 2,000 bytes, is the largest
envelope frame of IEEE Std 802.3 (maxEnvelopeFrameSize, subclause 4.4.2); 9,216 bytes holds a
jumbo frame. Where the cipher
is iterative the port forwards only whole frames, so continuity holds for frames up to this
length (longer frames are legal and may leave with gaps).

Two widths are the same in every configuration and are constants of ``jice_pkg``, not fields:
``AddrWidth`` = 48 (AXI4 address and descriptor pointer bits) and ``IdWidth`` = 4 (AXI4 ID
bits, enough for 16 read bursts).

Types. Everything that does not depend on the configuration (encodings, the descriptor and
completion layouts, the AXI4 address and response channels, read requests, segments, AES
operations, lent slots, output blocks, key-load requests and responses) is in ``jice_pkg``. The
shared stream types whose widths follow the configuration (``jice_axi_r_t``, ``jice_axi_w_t``,
``jice_rd_data_t``, ``jice_job_t``, ``jice_wjob_t``, ``jice_cpl_evt_t``, ``jice_item_t``,
``jice_hpow_t``, ``jice_jres_t``, ``jice_ctx_t``) are not package types: each module declares
them from its own ``Cfg`` with the macros of ``rtl/pkg/jice_cfg_types.svh``: one line
``localparam type jice_item_t = `JICE_ITEM_T(Cfg)`` per type in its parameter list (where ports
use them) or ``JICE_CFG_TYPEDEFS(Cfg)`` as typedefs in a module body or package (``jice_top``, the
testbench). Modules with equal ``Cfg`` get types of equal layout, so ports connect; a module
that uses no configuration-dependent type or width takes no ``Cfg``. Unit-local types that
follow the configuration are declared the same way by a macro file of the unit.

Interfaces between units
========================

All streams use valid/ready: a transfer happens on a rising edge with valid and ready high;
valid never depends combinationally on ready; payload is stable while valid is high and ready is
low. Types are in ``jice_pkg`` or, where their widths follow the configuration, declared from
``Cfg`` by ``jice_cfg_types.svh`` (section "Configuration parameters"). Every stream is in one
global job order: the scheduler issues jobs in one sequence to the formatter and to the write
DMA, and every later unit keeps it.

Scheduler to read DMA, formatter to read DMA (``jice_rd_req_t``)
  Segments of a read stream: address, byte length (1..65535), client, user field, queue (the
  read DMA drives ARPROT from the queue's Q_PROT), last. The two
  requesters share the read DMA through ``jice_rr_arb`` in ``jice_top``. A stream is the
  consecutive segments of one requester up to one with ``last``; the arbiter keeps a stream's
  segments together (it re-arbitrates only after a ``last``).

Read DMA to scheduler and formatter (``jice_rd_data_t``)
  One stream word per transfer, in request order, with client and user copied from the request.
  ``jice_top`` routes words with client RD_DESC and RD_LIST to the scheduler and the others to
  the formatter. Because the order is global, a stalled consumer holds the words behind it;
  neither consumer waits for the other, so this cannot deadlock (each requester issues a
  request only when it has room for its data; the formatter's data drains to memory through the
  crypto core and the write DMA, which depend on nothing the scheduler has not already issued).

Scheduler to formatter: job (``jice_job_t``) and read segments (``jice_seg_t``)
  One job record per descriptor, then ``aad_segs`` AAD segments and ``text_segs`` text segments on
  the read-segment stream. A job with status other than ST_OK has no segments and no crypto work.

Scheduler to write DMA: write job (``jice_wjob_t``) and output segments (``jice_seg_t``)
  Pushed in the same order as the jobs to the formatter, with ``dst_segs`` output segments.

Formatter to context store
  ``ctx_req`` (valid/ready, context number), ``ctx_rsp`` (valid/ready, ``jice_ctx_t``, with the
  usage policy ``ctx_rsp_policy``). No read is held: a read before an install's write returns the
  old word, after it the new one. For the install interlock the formatter gives the store
  ``ctx_busy_tags`` (a bit per job tag: the job read the context ``ctx_busy_query``, or any context
  with ``ctx_busy_all``, and has not been released); the store answers a key-load operation only
  after the tags that read before its write are released (``ctx.rst``).

Formatter to crypto core
  * items (``jice_item_t`` with ``jice_aes_op_t``), valid/ready: every item takes one AES slot so
    that the order survives the fixed-latency pipeline; items that need no cipher (AAD, LEN,
    TAG, END) do not enable the AES stage registers.
  * H powers (``jice_hpow_t``), valid/ready: one per data hash, pushed no later than the hash's
    first item.
  * lent IV-hash slots (``jice_ghlend_t``), valid/ready, and the IV hash result (128 bits, valid).
  * job release: the job tag of every job result, so that the formatter frees its tag.

Context store to crypto core (H-power unit)
  Lent AES slot (``jice_aeslend_t``, valid/ready; result valid with 128 bits) and lent GHASH raw
  multiply (``jice_ghlend_t`` with raw = 1; result valid with 128 bits).

Crypto core to write DMA
  Output blocks (``jice_oblk_t``, valid/ready, text only, with ``last`` on the job's final
  block) and job results (``jice_jres_t``, valid/ready, one per job, status and tag).

Write DMA to scheduler
  Completion events (``jice_cpl_evt_t``, valid pulse, no ready: the scheduler always takes
  them) after the completion record write is acknowledged. The scheduler frees the ring slot,
  updates the completion index and forwards the event to the register file.

Register file to scheduler
  Per queue ``jice_qcfg_t`` (static while the queue is enabled), producer index (doorbell),
  a flush pulse; back per queue ``jice_qstat_t`` and completion events for interrupts.

DMA engines to register file
  ``stale_rsp_o`` of each engine: a one-cycle pulse per AXI4 R beat (read DMA) or B response
  (write DMA) dropped because no burst waits for it (after a reset of that engine alone);
  ``jice_regs`` takes them as ``rd_stale_i`` and ``wr_stale_i``.

Inline port to context store, crypto core and register file
  Frame start (valid/ready request ``jice_inl_start_req_t``, response ``jice_inl_start_rsp_t``
  with the context record ``jice_ctx_t``), frame end (valid/ready request
  ``jice_inl_end_req_t``, response ``jice_inl_end_rsp_t``, the replay read-modify-write) and
  ``inl_res_done_i`` of the store (a frame result left the crypto core); the inline items, H
  powers, text blocks and frame results on the ``inl_*`` ports of ``jice_gcm_core``, where an
  inline item enters the AES ahead of a look-aside item in the cycle it is ready, and
  ``inl_busy`` keeps the core's clock gate open while a frame is in the port. The register file
  gives the PN exhaustion threshold and takes the threshold events and the frame counters. The
  records and their ordering rules are in ``inline.rst`` (section "Interfaces"). The inline
  port's strict priority is taken at the crypto core input, block by block, so it never stops
  the scheduler's job hand-over (the scheduler has no inline request port).

AXI4 master
  The read DMA owns AR and R; the write DMA owns AW, W and B. Read IDs are
  0..MaxReadBursts-1, the lowest free one for each burst (the read DMA's slot table of
  2 x MaxReadBursts entries maps them to reorder-buffer positions); the write DMA uses AWID 0 for every write, so write responses return in
  issue order (see ``wdma.rst``). ARCACHE,
  AWCACHE = 4'b0011 (normal, non-cacheable, bufferable), ARPROT, AWPROT = 3'b010 (non-secure data,
  unprivileged), no locks, no QoS.

Crypto core data flow
=====================

Each item enters the AES pipeline (its counter block ``ctr`` and key) and, on the same cycle,
the delay FIFO (item fields without key and counter). Latency is fixed, so each AES output pops
one delay-FIFO entry. Then:

* ITEM_J0: the keystream E(K,J0) goes to the tag unit.
* ITEM_TEXT: output = data XOR keystream, bytes past ``nbytes`` zeroed. The output block goes to
  the write DMA; the GHASH input is the ciphertext (the output for encryption, ``data`` for
  decryption).
* ITEM_AAD, ITEM_LEN: ``data`` goes to GHASH. ITEM_LEN has ``hash_last``.
* ITEM_TAG: ``data`` is the expected tag, to the tag unit. ITEM_END: status only.
* Every item with ``job_last`` gives the tag unit the job's info (direction, tag length, status).

GHASH block i of a hash is multiplied by H^pow with pow = min(q, blocks left including itself)
and enters lane i mod q; the hash is the XOR of the q lane accumulators after the last block.
The pending FIFO in front of GHASH absorbs cycles taken by lent slots, which have priority.

The AES pipeline has no stall. The core accepts an item only while it holds a credit for the
item's outputs (the output-block FIFO and the GHASH pending FIFO), so backpressure from the
write DMA stops items at the core's input and never inside the pipeline.

Byte and bit order
==================

AXI4 words and the read and output streams are in bus order (stream byte i at bits
[8i+7:8i]). Crypto blocks are in block order (byte 0 at bits [127:120]), as in the GCM
specification, so the GHASH field element of a block has x^0 at bit 127. Keys are block order
from bit 255: AES-128 uses key[255:128], AES-192 key[255:64].

Cycle budget
============

See ``budget.rst``.

Unit ports
==========

The port lists below are the contract between units; ``jice_top`` connects them by name. Types
come from ``jice_pkg`` and ``jice_cfg_types.svh``; ``N`` is ``Cfg.NumQueues``. Every unit listed
takes ``parameter jice_cfg_t Cfg``; the parameters shown are those besides it. Every module
also has ``clk_i`` and ``rst_ni`` first (the register file has both clock domains).

jice_aes (``rtl/aes``)::

  parameter int unsigned MetaWidth = 1   // Cfg.AesUnrolled, Cfg.AesKeySizes pick the pipeline
  input  in_valid_i, output in_ready_o (constant 1 when unrolled), input in_active_i,
  input  jice_aes_op_t in_op_i, input [MetaWidth-1:0] in_meta_i,
  output out_valid_o, output [127:0] out_block_o, output [MetaWidth-1:0] out_meta_o
  // no output stall; fixed latency (unrolled) and blocks leave in the order they entered;
  // in_active_i = 0: the slot carries only meta, stage data registers are not enabled

jice_ghash (``rtl/ghash``)::

  // Cfg.GhashLanes (q) lanes, Cfg.GhashMulStages (L) multiplier stages
  input  blk_valid_i, output blk_ready_o, input [127:0] blk_i, input [PowWidth-1:0] blk_pow_i,
  input  blk_first_i, input blk_last_i,
  input  hpow_valid_i, output hpow_ready_o, input jice_hpow_t hpow_i,  // one per data hash
  input  lend_valid_i, output lend_ready_o, input jice_ghlend_t lend_i, input lend_id_i,
  output hash_valid_o, output [127:0] hash_o,                          // data hashes, in order
  output lend_res_valid_o, output [127:0] lend_res_o, output lend_res_id_o
  // lent slots have priority over data blocks; results have no ready

jice_tag (``rtl/tag``)::

  input  test_en_i, input key_purge_i,                                  // scan; zero free entries
  input  enc_j0_valid_i, input [127:0] enc_j0_i,                        // E(K,J0), block order
  input  hash_valid_i, input [127:0] hash_i,                            // final GHASH
  input  info_valid_i, output info_ready_o, input jice_item_t info_i,   // job_last item
  output jres_valid_o, input jres_ready_i, output jice_jres_t jres_o,
  output entry_free_o, output idle_o
  // E(K,J0) and the hash have no ready: the caller holds a credit per entry (entry_free_o)

jice_gcm_core (``rtl/core``)::

  input  test_en_i, input key_purge_i,
  input  item_valid_i, output item_ready_o, input jice_item_t item_i, input jice_aes_op_t aes_op_i,
  input  hpow_valid_i, output hpow_ready_o, input hpow_job_i, input jice_hpow_t hpow_i,
  input  iv_hash_valid_i, output iv_hash_ready_o, input jice_ghlend_t iv_hash_i,
  output iv_hash_res_valid_o, output [127:0] iv_hash_res_o,
  input  hkey_aes_valid_i, output hkey_aes_ready_o, input jice_aeslend_t hkey_aes_i,
  output hkey_aes_res_valid_o, output [127:0] hkey_aes_res_o,
  input  hkey_aes_soon_i,   // the lent AES request follows next cycle: opens the clock gate
  input  hkey_mul_valid_i, output hkey_mul_ready_o, input jice_ghlend_t hkey_mul_i,
  output hkey_mul_res_valid_o, output [127:0] hkey_mul_res_o,
  output oblk_valid_o, input oblk_ready_i, output jice_oblk_t oblk_o,
  output jres_valid_o, input jres_ready_i, output jice_jres_t jres_o,
  // inline port: items with priority at the AES input, H powers (one per frame, no later
  // than its first item), text blocks and frame results in frame order
  input  inl_item_valid_i, output inl_item_ready_o, input jice_item_t inl_item_i,
  input  jice_aes_op_t inl_aes_op_i,
  input  inl_hpow_valid_i, output inl_hpow_ready_o, input jice_hpow_t inl_hpow_i,
  output inl_oblk_valid_o, input inl_oblk_ready_i, output jice_oblk_t inl_oblk_o,
  output inl_res_valid_o, input inl_res_ready_i, output jice_jres_t inl_res_o,
  input  inl_busy_i,                         // a frame is in the inline port: gate open
  output idle_o

jice_rdma (``rtl/dma``)::

  // Cfg.MaxReadBursts outstanding bursts; reorder buffer of at least Cfg.RobBeats beats and
  // at least MaxReadBursts x 16 beats (power of two)
  input  req_valid_i, output req_ready_o, input jice_rd_req_t req_i,
  output data_valid_o, input data_ready_i, output jice_rd_data_t data_o,
  output ar_valid_o, input ar_ready_i, output jice_axi_ax_t ar_o,
  input  r_valid_i, output r_ready_o, input jice_axi_r_t r_i,
  output stale_rsp_o,                        // pulse per dropped R beat (no burst waiting)
  output idle_o

jice_wdma (``rtl/dma``)::

  input  wjob_valid_i, output wjob_ready_o, input jice_wjob_t wjob_i,
  input  seg_valid_i, output seg_ready_o, input jice_seg_t seg_i,
  input  oblk_valid_i, output oblk_ready_o, input jice_oblk_t oblk_i,
  input  jres_valid_i, output jres_ready_o, input jice_jres_t jres_i,
  output cpl_evt_valid_o, output jice_cpl_evt_t cpl_evt_o,
  output aw_valid_o, input aw_ready_i, output jice_axi_ax_t aw_o,
  output w_valid_o, input w_ready_i, output jice_axi_w_t w_o,
  input  b_valid_i, output b_ready_o, input jice_axi_b_t b_i,
  output stale_rsp_o,                        // pulse per dropped B response (no burst waiting)
  output idle_o

jice_sched (``rtl/sched``)::

  input  global_enable_i, input jice_qcfg_t qcfg_i [N], input [15:0] qprod_i [N],
  input  qflush_i [N], output jice_qstat_t qstat_o [N],
  output rd_req_valid_o, input rd_req_ready_i, output jice_rd_req_t rd_req_o,
  input  rd_data_valid_i, output rd_data_ready_o, input jice_rd_data_t rd_data_i,
  output job_valid_o, input job_ready_i, output jice_job_t job_o,
  output rseg_valid_o, input rseg_ready_i, output jice_seg_t rseg_o,
  output wjob_valid_o, input wjob_ready_i, output jice_wjob_t wjob_o,
  output wseg_valid_o, input wseg_ready_i, output jice_seg_t wseg_o,
  input  cpl_evt_valid_i, input jice_cpl_evt_t cpl_evt_i,
  output idle_o

jice_fmt (``rtl/fmt``)::

  input  test_en_i, input key_purge_i,       // scan; clear the idle key and H copies
  input  job_valid_i, output job_ready_o, input jice_job_t job_i,
  input  rseg_valid_i, output rseg_ready_o, input jice_seg_t rseg_i,
  output rd_req_valid_o, input rd_req_ready_i, output jice_rd_req_t rd_req_o,
  input  rd_data_valid_i, output rd_data_ready_o, input jice_rd_data_t rd_data_i,
  output ctx_req_valid_o, input ctx_req_ready_i, output [CtxIdxWidth-1:0] ctx_req_o,
  input  ctx_rsp_valid_i, output ctx_rsp_ready_o, input jice_ctx_t ctx_rsp_i,
  input  jice_policy_t ctx_rsp_policy_i,
  input  [CtxIdxWidth-1:0] ctx_busy_query_i, input ctx_busy_all_i,
  output [Cfg.MaxJobs-1:0] ctx_busy_tags_o,
  output item_valid_o, input item_ready_i, output jice_item_t item_o, output jice_aes_op_t aes_op_o,
  output hpow_valid_o, input hpow_ready_i, output hpow_job_o, output jice_hpow_t hpow_o,
  output iv_hash_valid_o, input iv_hash_ready_i, output jice_ghlend_t iv_hash_o,
  input  iv_hash_res_valid_i, input [127:0] iv_hash_res_i,
  input  jres_done_i, input [JobTagWidth-1:0] jres_job_i,   // job result left the crypto core
  output idle_o

jice_ctx (``rtl/ctx``)::

  input  test_en_i,
  input  kl_req_valid_i, output kl_req_ready_o, input jice_kl_req_t kl_req_i,
  output kl_rsp_valid_o, input kl_rsp_ready_i, output jice_kl_rsp_t kl_rsp_o,
  input  ctx_req_valid_i, output ctx_req_ready_o, input [CtxIdxWidth-1:0] ctx_req_i,
  output ctx_rsp_valid_o, input ctx_rsp_ready_i, output jice_ctx_t ctx_rsp_o,
  output jice_policy_t ctx_rsp_policy_o,
  output [CtxIdxWidth-1:0] ctx_busy_query_o, output ctx_busy_all_o,
  input  [Cfg.MaxJobs-1:0] ctx_busy_tags_i,
  // inline port: frame start and end (jice_inl_pkg records), frame results that left the
  // crypto core (ctx.rst)
  input  inl_start_req_valid_i, output inl_start_req_ready_o,
  input  jice_inl_start_req_t inl_start_req_i,
  output inl_start_rsp_valid_o, input inl_start_rsp_ready_i,
  output jice_inl_start_rsp_t inl_start_rsp_o, output jice_ctx_t inl_start_rsp_ctx_o,
  input  inl_end_req_valid_i, output inl_end_req_ready_o, input jice_inl_end_req_t inl_end_req_i,
  output inl_end_rsp_valid_o, input inl_end_rsp_ready_i, output jice_inl_end_rsp_t inl_end_rsp_o,
  input  inl_res_done_i,
  output hkey_aes_valid_o, input hkey_aes_ready_i, output jice_aeslend_t hkey_aes_o,
  input  hkey_aes_res_valid_i, input [127:0] hkey_aes_res_i,
  output hkey_aes_soon_o,   // an install was taken: its lent AES request follows next cycle
  output hkey_mul_valid_o, input hkey_mul_ready_i, output jice_ghlend_t hkey_mul_o,
  input  hkey_mul_res_valid_i, input [127:0] hkey_mul_res_i,
  output kl_busy_o,
  // PN thresholds (32-bit PNs, XPN) and the threshold events, one context at a time
  input  [31:0] pn_thresh_i, input [63:0] xpn_thresh_i,
  output pn_event_valid_o, input pn_event_ready_i, output [CtxIdxWidth-1:0] pn_event_ctx_o,
  // one-cycle pulse at the end of every install and zeroize, before KLR_OK: every unit that
  // holds an idle copy of a key or H clears it (context store, "Copies of keys and H")
  output key_purge_o,
  // ECC events: corrected single-bit errors (key word, PN word), an uncorrectable read
  output [1:0] ecc_corr_o, output ecc_uncorr_o

jice_regs (``rtl/regs``)::

  input  apb_clk_i, apb_rst_ni, clk_i, rst_ni,
  input  psel_i, penable_i, pwrite_i, input [11:0] paddr_i, input [31:0] pwdata_i,
  input  [3:0] pstrb_i, input [2:0] pprot_i,
  output [31:0] prdata_o, output pready_o, output pslverr_o,
  output irq_o,                                                  // APB clock domain
  output global_enable_o, output jice_qcfg_t qcfg_o [N], output [15:0] qprod_o [N],
  output qflush_o [N], input jice_qstat_t qstat_i [N],           // core clock domain
  input  cpl_evt_valid_i, input jice_cpl_evt_t cpl_evt_i, input core_idle_i, input kl_busy_i,
  // PN thresholds and the context store's threshold events (one context at a time, taken
  // while INL_PN_CTX is free), inline frame counters (32 bits each, wrapping)
  output [31:0] inl_pn_thresh_o, output [63:0] inl_xpn_thresh_o,
  input  inl_pn_event_valid_i, output inl_pn_event_ready_o,
  input  [CtxWidth-1:0] inl_pn_event_ctx_i,
  input  [31:0] inl_cnt_protected_i, inl_cnt_validated_i, inl_cnt_icv_fail_i,
  input  [31:0] inl_cnt_replay_fail_i, inl_cnt_err_i,  // err: the inline port's count of
                                                       // frames with any flag but ICV and
                                                       // replay failures
  // one pulse per AXI4 R (read DMA) or B (write DMA) response dropped (core clock domain)
  input  rd_stale_i, input wr_stale_i,
  // context store ECC events (CTX_ECC_CORR counter, IRQ_STATUS.CTX_ECC)
  input  [1:0] ctx_ecc_corr_i, input ctx_ecc_uncorr_i

jice_inl (``rtl/inline``)::

  input  test_en_i, input key_purge_i,       // scan; clear idle key, H and SCI copies
  // AXI4-Stream ingress (tuser: jice_sb_t on the first beat) and egress (tuser: jice_es_t on
  // the last beat), data Cfg.DataWidth, keep Cfg.DataWidth / 8
  input  s_axis_tvalid_i, output s_axis_tready_o, input s_axis_tdata_i, s_axis_tkeep_i,
  input  s_axis_tlast_i, input jice_sb_t s_axis_tuser_i,
  output m_axis_tvalid_o, input m_axis_tready_i, output m_axis_tdata_o, m_axis_tkeep_o,
  output m_axis_tlast_o, output jice_es_t m_axis_tuser_o,
  // context store: frame start and frame end (replay check)
  output ctx_start_req_valid_o, input ctx_start_req_ready_i,
  output jice_inl_start_req_t ctx_start_req_o,
  input  ctx_start_rsp_valid_i, output ctx_start_rsp_ready_o,
  input  jice_inl_start_rsp_t ctx_start_rsp_i, input jice_ctx_t ctx_start_rsp_ctx_i,
  output ctx_end_req_valid_o, input ctx_end_req_ready_i, output jice_inl_end_req_t ctx_end_req_o,
  input  ctx_end_rsp_valid_i, output ctx_end_rsp_ready_o, input jice_inl_end_rsp_t ctx_end_rsp_i,
  // crypto core: items, H powers, text blocks, frame results
  output inl_item_valid_o, input inl_item_ready_i, output jice_item_t inl_item_o,
  output jice_aes_op_t inl_aes_op_o,
  output inl_hpow_valid_o, input inl_hpow_ready_i, output jice_hpow_t inl_hpow_o,
  input  inl_oblk_valid_i, output inl_oblk_ready_o, input jice_oblk_t inl_oblk_i,
  input  inl_res_valid_i, output inl_res_ready_o, input jice_jres_t inl_res_i,
  output inl_busy_o,                         // a frame is in the port: keep the core's clock on
  // register file: frame counters (wrapping); the PN threshold events are the context store's
  output [31:0] cnt_protected_o, cnt_validated_o, cnt_icv_fail_o, cnt_replay_fail_o,
  output [31:0] cnt_err_o,                  // frames with a flag other than ICV_FAIL, REPLAY_FAIL
  output idle_o                              // no frame in the port

Top-level ports (``jice_top``)
==============================

::

  parameter jice_cfg_t Cfg = jice_cfg_pkg::JiceCfgZonalGateway
  // core clock and reset, APB clock and reset (active low, asynchronous)
  input  clk_i, rst_ni, apb_clk_i, apb_rst_ni,
  // design for test: forces clock gates open, bypasses reset synchronizers
  input  test_en_i,
  // APB4 slave
  input  psel_i, penable_i, pwrite_i, [11:0] paddr_i, [31:0] pwdata_i, [3:0] pstrb_i, [2:0] pprot_i,
  output [31:0] prdata_o, pready_o, pslverr_o,
  // interrupt, level, APB clock domain
  output irq_o,
  // AXI4 master (m_axi_<channel><signal>_<dir>), IDs IdWidth, data Cfg.DataWidth, strobes
  // Cfg.DataWidth / 8
  output m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
         m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o, m_axi_awqos_o, m_axi_awvalid_o,
  input  m_axi_awready_i,
  output m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o, m_axi_wvalid_o, input m_axi_wready_i,
  input  m_axi_bid_i, m_axi_bresp_i, m_axi_bvalid_i, output m_axi_bready_o,
  output m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
         m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o, m_axi_arqos_o, m_axi_arvalid_o,
  input  m_axi_arready_i,
  input  m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i, m_axi_rvalid_i,
  output m_axi_rready_o,
  // AXI4-Stream ingress from the MAC (tdata Cfg.DataWidth, tkeep Cfg.DataWidth / 8 bits);
  // tuser carries jice_sb_t on the first beat of a frame
  input  s_axis_tvalid_i, output s_axis_tready_o, input s_axis_tdata_i, s_axis_tkeep_i,
  input  s_axis_tlast_i, s_axis_tuser_i [SidebandWidth],
  // AXI4-Stream egress to the MAC; tuser carries jice_es_t on the last beat of a frame
  output m_axis_tvalid_o, input m_axis_tready_i, output m_axis_tdata_o, m_axis_tkeep_o,
  output m_axis_tlast_o, m_axis_tuser_o [EgressStatusWidth],
  // key-load port from the HSM (core clock domain)
  input  kl_req_valid_i, output kl_req_ready_o, input [2:0] kl_req_op_i, [7:0] kl_req_ctx_i,
  input  [1:0] kl_req_key_size_i, [255:0] kl_req_key_i, kl_req_xpn_i,
  input  [63:0] kl_req_sci_i, [31:0] kl_req_ssci_i, [95:0] kl_req_salt_i,
  input  [31:0] kl_req_replay_window_i, [63:0] kl_req_next_pn_i,
  input  [PolicyWidth-1:0] kl_req_policy_i,      // jice_policy_t
  output kl_rsp_valid_o, input kl_rsp_ready_i, output [2:0] kl_rsp_op_o, [7:0] kl_rsp_ctx_o,
  output [2:0] kl_rsp_status_o, kl_rsp_xpn_o,
  output [64:0] kl_rsp_tx_next_pn_o, [64:0] kl_rsp_rx_lowest_pn_o   // PN operations
