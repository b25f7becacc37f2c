=====================================
Context store (``rtl/ctx``)
=====================================

``jice_ctx`` holds the key contexts, answers the formatter's context reads and the inline port's
frame starts and frame ends, and serves the key-load port: install (with the H-power computation
and the install interlock), zeroize one and zeroize all. The key-load operations are those of the
programming model, section "Key-load port"; the inline interfaces are those of the inline port's
specification (``inline.rst``, sections "Transmit PN", "Receive replay state", "Errors" and
"Interfaces"). No read of any context is ever held: an install computes its powers while the
context keeps serving its old key, writes the new word in one cycle and then waits, before it
answers, for the jobs and frames that read the old word.

Ports
=====

Besides ``clk_i``, ``rst_ni`` and the parameter ``Cfg`` (``InlFrames``, default 32: validated
frames with crypto work between their frame start and their frame end)::

  // key-load port
  input  kl_req_valid_i, output kl_req_ready_o, input jice_kl_req_t kl_req_i,
  output kl_rsp_valid_o, input kl_rsp_ready_i, output jice_kl_rsp_t kl_rsp_o,
  // formatter: context reads and responses (key record and usage policy)
  input  ctx_req_valid_i, output ctx_req_ready_o, input [CtxIdxWidth-1:0] ctx_req_i,
  output ctx_rsp_valid_o, input ctx_rsp_ready_i, output jice_ctx_t ctx_rsp_o,
  output jice_policy_t ctx_rsp_policy_o,
  // formatter: job tags that read the queried context (install interlock)
  output [CtxIdxWidth-1:0] ctx_busy_query_o, output ctx_busy_all_o,
  input  [Cfg.MaxJobs-1:0] ctx_busy_tags_i,
  // inline port: frame start, frame end (jice_inl_pkg records), frame results
  input  inl_start_req_valid_i, output inl_start_req_ready_o, input jice_inl_start_req_t ...,
  output inl_start_rsp_valid_o, input inl_start_rsp_ready_i, output jice_inl_start_rsp_t ...,
  output jice_ctx_t inl_start_rsp_ctx_o,
  input  inl_end_req_valid_i, output inl_end_req_ready_o, input jice_inl_end_req_t ...,
  output inl_end_rsp_valid_o, input inl_end_rsp_ready_i, output jice_inl_end_rsp_t ...,
  input  inl_res_done_i,          // an inline frame result left the crypto core (its handshake)
  // crypto core: lent AES slot and lent GHASH raw multiply
  output hk_aes_valid_o, input hk_aes_ready_i, output jice_aeslend_t hk_aes_o,
  input  hk_aes_res_valid_i, input [127:0] hk_aes_res_i,
  output hk_mul_valid_o, input hk_mul_ready_i, output jice_ghlend_t hk_mul_o,
  input  hk_mul_res_valid_i, input [127:0] hk_mul_res_i,
  output kl_busy_o                // a key-load operation or the reset sweep runs

The inline records (``jice_inl_start_req_t`` {ctx, dir}, ``jice_inl_start_rsp_t`` {sci, pn,
ctx_err, no_key, policy_fail, pn_exhaust}, ``jice_inl_end_req_t`` {ctx, pn, ok},
``jice_inl_end_rsp_t`` {replay_ok}) are those of ``jice_inl_pkg``; ``jice_kl_req_t`` and
``jice_policy_t`` are in ``jice_pkg``.

Key and H bits leave the unit only on ``ctx_rsp_o`` (formatter), ``inl_start_rsp_ctx_o``
(inline port, frames with crypto work only) and ``hk_aes_o`` / ``hk_mul_o`` (the lent slots of
the crypto core); the key-load response carries operation, context and status only.

Structure
=========

=================  =============================================================================
Module             Function
=================  =============================================================================
jice_ctx           Key-load control (one operation at a time), request checks, working
                   registers, reset sweep and zeroize-all sweep, the drain after a write
                   (snapshot of the formatter's job tags and of the open inline frames), the
                   purge read, key-load response; packs the key word.
jice_ctx_ram       Key RAM (``jice_ram_1p``, NumContexts x CtxWordWidth; two words when
                   NumContexts = 1, as the wrapper needs two) and its port: key-load writes,
                   inline frame-start reads, formatter reads, purge reads, in that priority;
                   reads answered zero during sweeps; the formatter's response register.
jice_ctx_pn        PN RAM (``jice_ram_1p``, NumContexts x 98 bits) and the read-modify-write
                   pipeline of frame starts, frame ends and key-load PN writes; start errors,
                   PN assignment, replay check, forwarding, install epochs; the inline response
                   registers.
jice_ctx_hpow      H-power unit: H = E(K, 0^128) through the lent AES slot, H^2..H^q through
                   the lent GHASH raw multiply in rounds of independent products.
jice_ctx_pkg       Key word layout (offsets, and the positions that depend on q as functions of
                   the lane count), the PN word ``jice_ctx_pn_t``, the PN operations, the inline
                   policy check.
=================  =============================================================================

Context word layout
===================

A context is one key word in the key RAM and one PN word in the PN RAM. The key word width
rounds the used bits up to whole 256-bit columns, so that at zonal-gateway (q = 4, 256 contexts)
the key RAM is 256 x 1024 bits, four 256x256 macros: the key, H^1 and H^2, H^3 and H^4, and the
control fields each fill one macro. The ASAP7 macros have no write mask; every write writes the
whole word.

Key word:

=================================  ===================  ====================  ===============
Field                              Bits, q = 4          Bits, q = 2           Written by
=================================  ===================  ====================  ===============
key, block order from the top      255:0                255:0                 install
H^1                                383:256              383:256               install
H^2                                511:384              511:384               install
H^3                                639:512              --                    install
H^4                                767:640              --                    install
SCI                                831:768              575:512               install
usage policy (``jice_policy_t``)   844:832              588:576               install
installed                          845                  589                   install
key size (``jice_key_size_e``)     847:846              591:590               install
reserved                           1023:848             767:592               zero
=================================  ===================  ====================  ===============

In general the powers sit at 256 + 128 i and the control fields at 256 + 128 q
(``jice_ctx_ctrl_lsb``); the modules take q and NumContexts from their parameter ``Cfg``.
Body-controller: 16 x 768 bits. Key bits that the key size does not use (127:0 for AES-128,
63:0 for AES-192) are stored as zero. A zeroize writes the whole word zero.

PN word (``jice_ctx_pn_t``, 98 bits; the replay window sits beside the state it applies to, so
a frame end reads the PN RAM only):

=================================  ============  ==============================================
Field                              Bits          Install / zeroize
=================================  ============  ==============================================
receive next PN (``rx_next``)      32:0          initial PN (0 counts as 1) / 0
transmit next PN (``tx_next``)     65:33         initial PN (0 counts as 1) / 0
replay window                      97:66         the install's window / 0
=================================  ============  ==============================================

Next PNs are 33 bits: a transmit next PN of 2^32 is the exhausted state, and the receive next PN
after a frame with PN 0xFFFF_FFFF is 2^32. At zonal-gateway the PN RAM is 256 x 98 bits (one
fakeram_256x128 macro with ``JICE_ASAP7_MACROS``), at body-controller 16 x 98 flops. The SCI,
the policy, the window and the initial PN come only from the key-load port; no register reaches
them over APB.

Formatter context reads
=======================

A read is taken when the formatter's response register and the RAM output hold none of its
reads and the key RAM port is free (no key-load write and no inline frame start in the cycle);
``ctx_req_ready_o`` depends on registers and the frame start of the cycle only. The word is at
the RAM output in the next cycle and moves at once into the response register (valid 2 cycles
after the request), together with the usage policy for the formatter's policy check. Reads of a
context being installed are served like any other: before the install's write they return the
old word, after it the new one; each read returns one word whole. The response register is
zeroed when the formatter takes it.

Throughput: one read per 3 cycles (request, RAM, response register; the next read is taken in
the cycle after the response is taken). Jobs of three or more items (J0, at least one data or
length item, LEN) follow each other without a gap; empty jobs (J0 and LEN only) back to back lose
one cycle each.

Inline frame start and frame end
================================

The PN unit runs a three-stage read-modify-write pipeline on the PN RAM:

* R (request taken): a protect frame start reads the PN word, every frame start reads its key
  word in the key RAM (priority over the formatter); a frame end reads the PN word. A key-load
  PN write (install, zeroize one) enters here too.
* C (next cycle): both words are at the RAM outputs; the start errors, the PN, the replay check
  and the new PN word are decided; the responses are registered.
* W (next cycle): the new PN word is written. A write in W is forwarded to the operation in C
  (which read the RAM one cycle before the write), so read-modify-writes of one context back to
  back are exact; an operation reads the RAM only in a cycle without a W write (single port).

Frame start (response 2 cycles after the request; at most one per 3 cycles): the response
carries the SCI, the PN to use (protect) and the start errors, beside the key record.

* NO_KEY alone when the context holds no key; else POLICY_FAIL when the usage policy forbids
  inline frames (``allow_inline``) or the direction (protect: ``allow_encrypt``, validate:
  ``allow_decrypt``), and, when protecting, PN_EXHAUST when the transmit next PN is 2^32, each as
  it applies. CTX_ERR is never raised: the RAMs have no check code.
* A frame without a start error (a frame with crypto work) gets the key, key size and H powers;
  a protect frame gets the transmit next PN, and the store writes PN + 1 (from PN 0xFFFF_FFFF the
  next PN is 2^32: exhausted). A frame with a start error gets no key and no H (zero record, the
  ``installed`` bit as stored) and writes nothing, so it consumes no PN.
* The inline response register is zeroed when the inline port takes it.

Frame end (validated frames with crypto work, in frame order; response 2 cycles after the
request; at most one per 3 cycles, one cycle later when it meets a frame start): the replay
check PN >= max(1, rx_next - window), computed as PN + window >= rx_next, PN 0 never passes;
``rx_next`` becomes PN + 1 only when ``ok`` is set, the check passes and PN >= rx_next.

Install epochs: one bit per context, flipped by every install and zeroize one of the context (in
the cycle of its write) and for every context by zeroize all. A validated frame with crypto work
queues the epoch of its start in a FIFO (``InlFrames`` entries; frame starts wait while it is
full); its frame end pops it. If the epoch changed, the frame used a key that has been replaced:
the frame end fails (``replay_ok`` = 0, the frame leaves with REPLAY_FAIL) and updates nothing,
so an in-flight frame never moves the new key's replay state. Only frames in flight across an
install of their own context are affected.

Key-load operations
===================

One operation at a time; a new request is taken only when the previous one has been answered,
so responses are in request order. Checks when the request is taken: OP 3 gives KLR_BAD_OP; for
KL_INSTALL and KL_ZERO_ONE a context number not below NumContexts gives KLR_BAD_CTX; for
KL_INSTALL a key size not built (value 3, or its AesKeySizes bit clear) gives KLR_BAD_SIZE. A
refused request answers in the next cycle and changes nothing.

Install (cycle 0: request taken):

1. Cycle 0: key (unused bits cleared), key size, SCI, replay window, initial PN and policy into
   working registers; the H-power unit starts. The context keeps serving its old word.
2. The lent AES slot computes H = E(K, 0^128); then H^2..H^q in rounds through the lent
   multiply: round r (base b = 2^(r-1)) sends H^b x H^j for j = 1..min(b, q - b) back to back and
   receives them in order, so the products of a round are in the pipelined multiplier together
   (q = 4: H^2; then H^3 and H^4 together; q = 8: H^5..H^8 in the third round). ceil(log2 q)
   rounds, q - 1 products.
3. Write cycle W, two cycles after the last product: the key word (key, powers, SCI, policy,
   installed, key size) into the key RAM, the PN word (both next PNs the initial PN, 0 counting as
   1, and the window) into the PN pipeline, the context's epoch flipped. The key and power working
   registers are zeroed. Reads taken from W + 1 on return the new word.
4. Drain (below) from W + 1; KLR_OK when it is complete.

Zeroize one: the write of a zero key word and a zero PN word (epoch flipped) in cycle 1, then the
drain. Jobs and frames that read the context before the write finish with their copy of the key;
reads after it return installed = 0 (jobs end with ST_NO_KEY, frames with NO_KEY).

Zeroize all, and the sweep after reset: one zero key word per cycle for contexts 0..N-1 from
cycle 1, the zero PN words two cycles behind (after the last PN write of any operation taken
before), every epoch flipped in cycle 1 (reset: all zero). From cycle 1 until the last PN write
(N + 2 cycles) every formatter read and frame start is answered with the zero word without using
the RAM, at the full rate, so no read is held and none returns an old key; frame ends of frames
that started before are stale (no RAM access, no update). The reset sweep has no response;
``kl_busy_o`` is high during it and no key-load request is taken. The RAM contents are never
relied on before they are written. Zeroize all then drains like the others.

``kl_busy_o`` is high from a request's acceptance until its response and during the reset sweep.

Drain after the write
=====================

After the write the store answers only when every job and frame that read the old word has
finished, and no register of the store holds the replaced word:

* Jobs: in the cycle after the write (zeroize all: after the first sweep write) the store takes a
  snapshot of ``ctx_busy_tags_i``, the formatter's job tags whose context read was taken before
  that cycle and whose context is ``ctx_busy_query_o`` (every context with ``ctx_busy_all_o``).
  Each snapshot bit clears for good when the tag's bit drops (the tag was released, its job result
  has left the crypto core). Jobs that read after the write use the new word and do not join.
* Frames: the store counts the frames with crypto work whose start it answered (the key left for
  the inline port) and whose result has not yet left the crypto core (``inl_res_done_i``, the
  core's inline result handshake, one per such frame, in frame order). The count in the cycle
  after the write is the number of frames, of any context, that read before it; as frames finish
  in order, the first that many results end them.
* Purge: the cycle after the write has no key-load write, so a key RAM read takes the port in it
  (a requester's read, or a purge read of the operation's context, which has the lowest priority):
  the RAM output (the wrapper's read-data hold, and the macro grid's hold register) then holds a
  word written after the operation. The response registers are zeroed when taken, and the jobs and
  frames that took an old word are among those drained; the working registers are zeroed at the
  write. After a zeroize response no register of the store holds the erased key or H.

Interface contract of the tag vector (``jice_fmt`` meets it; the unit test's formatter stand-in
models it): bit t of ``ctx_busy_tags_i`` in cycle X is 1 when tag t's context read was taken
before X, the tag was not released before X, and in cycle X - 1 ``ctx_busy_all_o`` was set or the
tag's context equalled ``ctx_busy_query_o`` (a registered compare). The query is stable from the
cycle after the request is taken until the response. A job that read before the write but is
released before the snapshot is already finished; a tag released and allocated again drops its
bit for at least one cycle in between, so the snapshot never follows the tag's next job.

Cycles from request to response
===============================

Cycle 0 is the request transfer, the bound is the first cycle of ``kl_rsp_valid_o``. LA is the
lent AES slot latency (transfer to ``hk_aes_res_valid_i``), LM the lent multiply latency
(transfer to ``hk_mul_res_valid_i``), R the release of the last snapshot job, D the result of the
last frame counted at the write, X the last lent-slot result of the install.

==============  ==========================================  ===================================
Operation       Idle engine, slots ready                    Under traffic
==============  ==========================================  ===================================
refused         1                                           1
install         LA + ceil(log2 q) LM + q + 5                max(X + 5, R + 3, D + 2)
zeroize one     4                                           max(4, R + 3, D + 2)
zeroize all     N + 5 (261 at 256 contexts, 21 at 16)       max(N + 5, R + 3, D + 2)
==============  ==========================================  ===================================

Under traffic X is later than in the idle case by the cycles the crypto core takes to grant the
lent slots (the AES slot comes after inline items, the multiply shares the GHASH lend port with
the formatter's IV hashes). R and D are bounded by the remaining time of the longest job or frame
in flight at the write: a job of 64 KiB AAD and 64 KiB text streams for about 8,200 items plus
its read and core latency, longer when the write DMA is back-pressured; a 16,383-byte frame takes
about 1,024 beats plus the inline latency (about 72 cycles at zonal-gateway). Nothing else waits:
the write never waits for a read, and reads never wait for an operation. The unit test checks
every response against these formulas exactly.

Measured in the unit test (``dv/unit/ctx``, ``dv/unit/ctx_bc``, stand-in latencies LA = 57 and
LM = 6 at zonal-gateway as the core's AES-256 pipeline and GHASH lend path, LA = 90 and LM = 4 at
body-controller): install 78 cycles idle at zonal-gateway (57 + 2 x 6 + 4 + 5; the earlier unit
with one product at a time needed about 80 cycles with the core's latencies), 101 at
body-controller; zeroize one 4; zeroize all 261 and 21; two products of a round in flight
together at q = 4. Inside the engine LA and LM are those of ``jice_gcm_core`` (``core.rst``:
the lent AES result leaves with the AES output, LA = 56 at zonal-gateway; a raw product takes the
spill register and the multiplier, LM = L + 2 = 6), so an idle install takes about 77 cycles; this
figure is not measured at the top level.

Copies of keys and H
====================

Every register that holds key or H bits, and when it lets them go:

* install working registers (key, H powers): zeroed in the write cycle (and during the reset
  sweep);
* key RAM output (the wrapper's read-data hold): replaced by the purge read after every write;
* formatter response register, inline start response register: zeroed when taken; a frame with
  a start error receives no key;
* outside the store: the lent-slot paths of the crypto core (the AES pipeline, the GHASH lend
  spill register), the formatter's AES operand, H-power and IV-hash registers (zeroed after the
  job's last item, its H powers and its last IV-hash block are taken, ``fmt.rst``), and the
  crypto items in the core and the inline port, which the drain waits for.

Checks
======

Concurrent assertions on every handshake (kl_req, kl_rsp, ctx_req, ctx_rsp, frame start and end,
hk_aes, hk_mul), lent-slot results only while requests are out (results never outnumber
requests), at most one key RAM user per cycle, no inline read during a write, no PN read in a
cycle with a PN write, the key word of a start aligned with it, frame ends only with a queued
start, the response registers free when loaded, no W write during a sweep, a read in the snapshot
cycle (purge), the response only after the drain, the install write only after the powers, a
stable query during an operation, the snapshot only shrinking, the open-frame count without
overflow or underflow, zero working registers between operations, one request per pipeline slot,
address ranges, and one key-load operation at a time. Elaboration checks, each message naming
the field: ``Cfg.NumContexts`` 1..256, ``Cfg.AesKeySizes`` nonzero, ``Cfg.GhashLanes`` 1..8,
``Cfg.MaxJobs`` 1..32, ``InlFrames`` 4..255, word width.

Tests
=====

``dv/unit/ctx`` (zonal-gateway) and ``dv/unit/ctx_bc`` (body-controller): ``jice_ctx`` with
stand-ins of the formatter (job tags, reads, the tag vector as specified above), of the inline
port (frame starts, results, frame ends) and of the lent slots (the reference model's AES and
GF(2^128) multiply, fixed latencies, random ready), all written from the interface contracts.
Expected values come from the specification through a model of context versions: a read taken
in cycle t returns the newest version whose operation was taken before t if that operation had
answered, else that version or the one before, always one version whole (key, key size, H powers
of the reference model, policy; SCI, PN and flags for a frame start). Sections: reads during the
reset sweep; idle latencies of every key size, zeroize one, zeroize all and every refused request;
300 random operations (installs with random SCI, policy, window and initial PN near 0 and near
2^32, zeroize one, zeroize all, refused requests, installs queued behind an install whose powers
are being computed) under random reads and frames on six contexts; protected frames back to back
on one context up to exhaustion and after a new install; frame ends with chosen PNs against
windows 0 and 4; frames in flight across an install of their context; zeroize one and all under
traffic. Checked: every response and frame-end answer, the response cycle of every operation
(table above), that no operation answers while a job or frame with the replaced version runs,
and after each zeroize that the working registers, the RAM output and the response registers
hold no erased key or H bits (zeroize all: all zero). Mutants run on copies (forwarding removed,
tag snapshot or frame count ignored, purge read removed, response register not zeroed, epoch
ignored, exhaustion ignored, wrong product operand, sweep zero answer removed) were each caught.
