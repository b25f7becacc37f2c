=====================================
Context store (``rtl/ctx``)
=====================================

``jice_ctx`` holds the key contexts on one single-port RAM, answers the formatter's context
reads, and serves the key-load port: install (with the H-power computation and the install
interlock), zeroize one and zeroize all. Ports are those of the architecture specification,
section "Unit ports"; the key-load operations are those of the programming model, section
"Key-load port". Key and H bits leave the unit only on ``ctx_rsp_o`` (to the formatter) and on
``hk_aes_o`` / ``hk_mul_o`` (the lent slots); the key-load response carries operation, context
and status only.

Structure
=========

=================  =============================================================================
Module             Function
=================  =============================================================================
jice_ctx           Key-load control (one operation at a time), request checks, install
                   interlock (hold, settle, drain), reset sweep, key-load response.
jice_ctx_ram       The RAM (``jice_ram_1p``, NumContexts x CtxWordWidth) and its port
                   arbitration: writes first, then in-order context reads; read hold of the
                   installing context; read block during sweeps; two-entry response buffer.
jice_ctx_hpow      H-power unit: H = E(K, 0^128) through the lent AES slot, H^(i+1) = H^i * H
                   through the lent GHASH raw multiply, power registers zeroed after use.
jice_ctx_pkg       Context word layout, pack and unpack functions.
=================  =============================================================================

Context word layout
===================

One RAM word per context. CtxWordWidth rounds the used bits up to whole 256-bit columns, so that
at zonal-gateway (q = 4, 256 contexts) the RAM is 256 x 1024 bits, four 256x256 macros: the key,
H^1 and H^2, H^3 and H^4, and the control fields each fill one macro. The ASAP7 macros have no
write mask; every write writes the whole word.

=================================  ===================  ====================  ===============
Field                              Bits, q = 4          Bits, q = 2           Written by
=================================  ===================  ====================  ===============
key, block order from the top      255:0                255:0                 install
H^1                                383:256              383:256               install
H^2                                511:384              511:384               install
H^3                                639:512              --                    install
H^4                                767:640              --                    install
transmit PN                        799:768              543:512               zero (reserved)
PN exhaustion threshold            831:800              575:544               zero (reserved)
receive replay state               895:832              639:576               zero (reserved)
usage policy                       927:896              671:640               zero (reserved)
installed                          928                  672                   install
key size (jice_key_size_e)         930:929              674:673               install
reserved                           1023:931             767:675               zero
=================================  ===================  ====================  ===============

In general the powers sit at 256 + 128 i, the control fields at CtxCtrlLsb = 256 + 128 q, as
listed in ``jice_ctx_pkg``. The transmit PN, threshold, replay state and policy are not used yet
(the inline port and the usage policy are not built); an install or a zeroize writes them zero.
Body-controller: 16 x 768 bits. Key bits that the key size does not use (127:0 for AES-128,
63:0 for AES-192) are stored as zero.

Context reads
=============

A read request is accepted when no write takes the port in that cycle, no sweep is running,
the context is not held by an install, and the RAM output register or the response register is
free. Response 2 cycles after the request (RAM, then response register), one per cycle, in
request order. ``ctx_req_ready_o`` depends on registers and the request's context only. A
response waits in the response register until the formatter takes it (at the job's first item),
and the next one waits in the RAM output register meanwhile.

Because responses are in request order, a held request also holds the requests behind it; the
other contexts are served whenever the head of the request stream is not the held context.

Key-load operations
===================

One operation at a time; a new request is accepted only when the previous one has been
answered, so responses are in request order. Checks when the request is taken: OP 3 gives
KLR_BAD_OP; for KL_INSTALL and KL_ZERO_ONE a context number not below NumContexts gives
KLR_BAD_CTX; for KL_INSTALL a key size not built (value 3, or its AesKeySizes bit clear) gives
KLR_BAD_SIZE. A refused request answers in the next cycle and changes nothing.

Install (cycle t0: request taken):

1. t0: key captured (unused bits cleared), query and hold context captured, H-power unit
   started.
2. From t0 + 1: reads of the context are held; ``ctx_busy_query_o`` = the context; the lent AES
   slot is requested with block 0^128 and the key.
3. H arrives after the AES slot latency; H^2..H^q follow, each one raw multiply request and its
   result (q - 1 multiplies in sequence).
4. In parallel the context's jobs drain: once no response of the context has been in the RAM
   output or response register for BusyLatency - 1 cycles (BusyLatency = 2 for ``jice_fmt``),
   ``ctx_busy_i`` covers every response the formatter took, and the first cycle in which it is 0
   marks the context drained. Reads of the context are held, so no new job can take the old key
   and the flag stays set.
5. When both are done: one write of key, powers, key size and installed; the key and power
   working registers are zeroed; the hold ends after the write cycle and KLR_OK is valid in the
   next cycle. Reads of the context from then on return the new key.

Duration: max(AES latency + (q - 1) x multiply latency + about 2q cycles, drain) + 2 cycles.
At zonal-gateway with a 57-cycle AES-256 latency and a 5-cycle multiply, about 80 cycles.

Zeroize one: the write of an all-zero word in t0 + 1, KLR_OK valid in t0 + 2. It does not wait
for jobs: jobs that already took the context finish with their copy of the key; reads taken
after the write return installed = 0 (jobs then end with ST_NO_KEY).

Zeroize all, and the sweep after reset: one zero write per cycle for contexts 0..NumContexts-1
(256 cycles at zonal-gateway), context reads blocked for the whole sweep (they are not
interleaved, so no read after the request returns an old key), KLR_OK after the last write.
The reset sweep needs no request and gives no response; ``kl_busy_o`` is high during it and no
key-load request is taken. The RAM contents are never relied on before they are written.

``kl_busy_o`` is high from a request's acceptance until its operation finishes and during the
reset sweep.

Install interlock timing
========================

The formatter marks a job as using its context in the cycle it takes the context response and
answers ``ctx_busy`` through two registers, so a response taken in cycle t shows in
``ctx_busy_i`` from t + 2, for the query of t + 1. The store holds reads of the context from
t0 + 1; a read it accepted in t0 is in its pipeline in t0 + 1 and counts as pending. It samples
``ctx_busy_i`` only after BusyLatency - 1 cycles without a pending response of the context, so
no job that took the old key is missed. The parameter ``BusyLatency`` of ``jice_ctx`` must be
raised if a register is added on ``ctx_busy`` between the units.

Checks
======

Concurrent assertions on every handshake (kl_req, kl_rsp, ctx_req, ctx_rsp, hk_aes, hk_mul),
results of the lent slots only while waiting for them, no read of the held context, no read
during a sweep or a write, address ranges, the install write only after the drain and the
powers, a stable query during the install, and one key-load operation at a time. Elaboration
checks: NumContexts, AesKeySizes, GhashLanes, BusyLatency, word width.
