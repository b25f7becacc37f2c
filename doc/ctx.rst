=====================================
Context store (``rtl/ctx``)
=====================================

``jice_ctx`` holds the key contexts, answers the formatter's context reads and the inline port's
frame starts and frame ends, and serves the key-load port: install (with the H-power computation
and the install interlock), zeroize one, zeroize all, and the PN operations (set the transmit
next PN, set the lowest acceptable PN, read both back). Each context has a cipher suite for the
inline port: GCM-AES with 32-bit PNs (IV = SCI || PN) or GCM-AES-XPN with 64-bit extended PNs
(IV = (SSCI || PN) XOR salt, IEEE 802.1AE-2018); both suites run side by side, frame by frame.
The store owns the PN threshold event (section "PN threshold events"). The key-load operations are those of the
programming model, section "Key-load port"; the inline interfaces are those of the inline port's
specification ("Inline stream port", sections "Transmit PN", "Receive replay state", "Errors" and
"Interfaces"). No read of any context is ever held: an install computes its powers while the
context keeps serving its old key, writes the new word in one cycle and then waits, before it
answers, for the jobs and frames of that context that read the old word. Both RAMs are SECDED
coded (section "ECC").

Ports
=====

Besides ``clk_i``, ``rst_ni``, ``test_en_i`` (forces the clock gates open, scan), the parameter
``Cfg`` and the parameter ``InlFrames`` (default 32: frames with crypto work between their frame
start and their result, and validated frames between their frame start and their frame end)::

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
  output inl_start_hold_o,        // no frame start is taken in the next cycle (from registers)
  input  inl_end_req_valid_i, output inl_end_req_ready_o, input jice_inl_end_req_t ...,
  output inl_end_rsp_valid_o, input inl_end_rsp_ready_i, output jice_inl_end_rsp_t ...,
  input  inl_res_done_i,          // an inline frame result left the crypto core (its handshake)
  // crypto core: lent AES slot and lent GHASH raw multiply
  output hkey_aes_valid_o, input hkey_aes_ready_i, output jice_aeslend_t hkey_aes_o,
  input  hkey_aes_res_valid_i, input [127:0] hkey_aes_res_i,
  output hkey_aes_soon_o,         // an install was taken: hkey_aes follows in the next cycle
                                  // (opens the crypto core's clock gate in time for it)
  output hkey_mul_valid_o, input hkey_mul_ready_i, output jice_ghlend_t hkey_mul_o,
  input  hkey_mul_res_valid_i, input [127:0] hkey_mul_res_i,
  output kl_busy_o,               // a key-load operation or the reset sweep runs
  // PN threshold: the register values, and one context at a time whose threshold was reached
  input  [31:0] pn_thresh_i,      // contexts of 32-bit PNs (INL_PN_THRESH)
  input  [63:0] xpn_thresh_i,     // XPN contexts (INL_XPN_THRESH_HI and _LO)
  output pn_event_valid_o, input pn_event_ready_i, output [CtxIdxWidth-1:0] pn_event_ctx_o,
  // key purge and ECC events
  output key_purge_o,             // one cycle at the end of every install and zeroize,
                                  // and at the end of the reset sweep
  output [1:0] ecc_corr_o,        // reads that corrected a code word (bit 0 key, bit 1 PN RAM)
  output ecc_uncorr_o,            // a read found an uncorrectable word
  output jice_ctx_ecc_err_t ecc_err_o  // with ecc_uncorr_o: {pn_word, code_word [4:0], ctx [7:0]}
                                       // of that word (the key word when both RAMs report one)

The inline records (``jice_inl_start_req_t`` {ctx, dir, pn [31:0]}, ``jice_inl_start_rsp_t``
{iv [95:0], pn [63:0], ctx_err, no_key, policy_fail, pn_exhaust}, ``jice_inl_end_req_t`` {ctx,
pn [63:0], ok}, ``jice_inl_end_rsp_t`` {replay_ok}) are those of ``jice_inl_pkg``;
``jice_kl_req_t``, ``jice_kl_rsp_t`` and ``jice_policy_t`` are in ``jice_pkg``.

Key-load records (``jice_pkg``, packed, first field at the top; the fields of the programming
model, section "Key-load port"):

==================  ===========================================================================
Record              Fields
==================  ===========================================================================
``jice_kl_req_t``   op (``jice_kl_op_e``, 3 bits), ctx [7:0], key_size, key [255:0], xpn,
                    sci [63:0], ssci [31:0], salt [95:0], replay_window [31:0],
                    next_pn [63:0], policy (``jice_policy_t``)
``jice_kl_rsp_t``   op, ctx [7:0], status (``jice_kl_status_e``, 3 bits), xpn,
                    tx_next_pn [64:0], rx_lowest_pn [64:0]
==================  ===========================================================================

Key and H bits leave the unit only on ``ctx_rsp_o`` (formatter), ``inl_start_rsp_ctx_o``
(inline port, frames with crypto work only) and ``hkey_aes_o`` / ``hkey_mul_o`` (the lent slots of
the crypto core); the salt and SSCI leave only inside the IV of a frame with crypto work
(``inl_start_rsp_o.iv``); the key-load response carries operation, context, status and, for the
PN operations, the PN state (not secret).

Structure
=========

=================  =============================================================================
Module             Function
=================  =============================================================================
jice_ctx           Key-load sequencing (one operation at a time), request checks, working
                   registers, the purge read, the key purge pulse, key-load response (with the
                   PN state of the PN operations), ECC event registers (with the word and
                   context of an uncorrectable event); packs the key word and the install's PN
                   word.
jice_ctx_drain     Sweep and drain control: the sweep step of the reset sweep and of zeroize
                   all (key and PN sweep writes), the snapshot of the formatter's job tags, the
                   open-frame FIFO with its marks, the drained condition of an operation, and
                   the check that the key RAM output was read after the last write.
jice_ctx_ram       Key RAM (``jice_ram_1p``, NumContexts x CtxWordWidth; two words when
                   NumContexts = 1, as the wrapper needs two) and its port: key-load writes,
                   inline frame-start reads, formatter reads, purge reads, ECC write-backs, in
                   that priority; SECDED encode and decode; reads answered zero during sweeps;
                   the formatter's response register and skid register; the ECC write-back
                   register.
jice_ctx_pn        PN RAM (``jice_ram_1p``, NumContexts x 187 bits) and the read-modify-write
                   pipeline of frame starts, frame ends and key-load PN operations; SECDED
                   encode, decode and write-back; start errors, PN assignment, XPN recovery,
                   IV, replay check, forwarding; the frame FIFO of validated frames with the
                   replay candidate of each, and the replaced receive state for frames in
                   flight across a key-load write; the inline response registers.
jice_ctx_pn_event  PN threshold events: the compare stage behind the PN pipeline's writes, a
                   flag per context (warned since its install) and a pending bitmap, reported
                   one context at a time to the register file.
jice_ctx_frames    FIFO of the contexts of open frames with a mark per entry (marked in one
                   cycle by a parallel compare), used for the open frames and the validated
                   frames awaiting their end. The free entry at the write pointer takes the
                   pushed context in every cycle, so the push (decided after the RAM decode)
                   drives only the entry state.
jice_ctx_hpow      H-power unit: H = E(K, 0^128) through the lent AES slot, H^2..H^q through
                   the lent GHASH raw multiply in rounds of independent products.
jice_ctx_pkg       Key word layout (offsets, and the positions that depend on q as functions of
                   the lane count), code words and check bits, the PN word ``jice_ctx_pn_t``,
                   the PN operations, the inline policy check, the XPN recovery.
=================  =============================================================================

Context word layout
===================

A context is one key word in the key RAM and one PN word in the PN RAM, each a set of SECDED
code words (section "ECC"). The key word width rounds the used bits and their check bits up to
whole 256-bit columns, so that at zonal-gateway (q = 4, 256 contexts) the key RAM is 256 x 1024
bits, four 256x256 macros: the key, H^1 and H^2, H^3 and H^4, and the control fields with the
check bits each fill one macro. The ASAP7 macros have no write mask; every write writes the
whole word with its check bits.

Key word (U = 256 + 128 q + 114 data bits, n = ceil(U / 64) code words):

=================================  ===================  ====================  ===============
Field                              Bits, q = 4          Bits, q = 2           Written by
=================================  ===================  ====================  ===============
key, block order from the top      255:0                255:0                 install
H^1                                383:256              383:256               install
H^2                                511:384              511:384               install
H^3                                639:512              --                    install
H^4                                767:640              --                    install
IV base (96 bits, below)           863:768              607:512               install
usage policy (``jice_policy_t``)   878:864              622:608               install
installed                          879                  623                   install
key size (``jice_key_size_e``)     881:880              625:624               install
check bits, code word i            882 + 8i +: 8        626 + 8i +: 8         every write
                                   (i = 0..13)          (i = 0..9)
reserved                           1023:994             767:706               zero
=================================  ===================  ====================  ===============

The IV base B is the part of the frame's IV that does not depend on the PN, so that every frame
forms its IV as IV = B XOR (0^32 || PN), with PN the frame's 64-bit PN, in one XOR and for both
suites without a multiplexer: GCM-AES (32-bit PNs, PN below 2^32): B = SCI || 0^32, so IV =
SCI || PN[31:0]; GCM-AES-XPN: B = (SSCI || 0^64) XOR salt, so IV = (SSCI || PN) XOR salt. The
install computes B from the request (SCI, or SSCI and salt); neither SCI, SSCI nor salt is kept
apart from it. The cipher suite flag itself sits in the PN word, beside the PNs it governs.

In general the powers sit at 256 + 128 i, the control fields at 256 + 128 q
(``jice_ctx_ctrl_lsb``) and the check bits at U (``jice_ctx_ecc_lsb``); the modules take q and
NumContexts from their parameter ``Cfg``. Body-controller: 16 x 768 bits. Key bits that the key
size does not use (127:0 for AES-128, 63:0 for AES-192) are stored as zero. A zeroize writes
zero data bits; their check bits are the address fold of the word (section "ECC"), so a
zeroized word is a valid code word of its own row only.

PN word (``jice_ctx_pn_t``, 163 data bits and 24 check bits, 187 bits in the RAM; the replay
window and the suite sit beside the state they apply to, so a frame start and a frame end read
the PN RAM and, for the PN, nothing else). P is the install's initial PN (0 counting as 1), W
its replay window:

=====================================  ============  ==========================================
Field                                  Bits          Install / zeroize
=====================================  ============  ==========================================
lowest acceptable PN (``rx_lowest``)   64:0          max(1, P - W) / 0
transmit next PN (``tx_next``)         129:65        P / 0
replay window (``window``)             161:130       W / 0
cipher suite (``xpn``)                 162           1 for GCM-AES-XPN / 0
check bits, code word 0 (63:0)         170:163       every write
check bits, code word 1 (127:64)       178:171       every write
check bits, code word 2 (162:128)      186:179       every write
=====================================  ============  ==========================================

Both PNs are 65 bits, so that the state after the suite's last PN is a value and not a wrap.
The last PN of a suite is M = 2^32 - 1 (GCM-AES) or 2^64 - 1 (XPN). A transmit next PN of
M + 1 is the exhausted state (the frame with PN M was the last to leave); a lowest acceptable PN
of M + 1 admits no frame (the frame with PN M was validated with the window 0). With 32-bit PNs
both stay at or below 2^32 (installs and sets above M are refused, section "Key-load
operations"). At zonal-gateway the PN RAM is 256 x 187 bits (with ``JICE_ASAP7_MACROS`` on three
fakeram_256x64 macros side by side, the wrapper's choice of the fewest bits), at
body-controller 16 x 187 flops (2,992 bits, at most 4,096). The SCI, SSCI, salt, suite, policy, window and initial PN come only from the
key-load port; no register reaches them over APB, and no key-load response returns the SCI,
SSCI, salt or window.

ECC
===

Both RAMs hold every word as SECDED code words (extended Hamming code, 64 data bits and 8 check
bits, a (72,64) code): single-bit errors are corrected, double-bit errors are detected. The
encoder and decoder are the common cells ``jice_secded_enc`` and ``jice_secded_dec``
("Common cells"); the check-bit count follows from the data width at elaboration.

Code words. Code word i of a word covers its data bits 64 i .. 64 i + 63 (from bit 0, the same
numbering as the layout tables); its 8 check bits sit at the word's check-bit field, bits
8 i .. 8 i + 7 of it. The last code word of a word is shortened: its data bits beyond the word's
data (key word: bits at or above U; PN word: bits 163 and up) are not stored and count as zero.

* Key word, q = 4 (U = 882, 14 code words): 0..3 the key (code word 0 is key bits 63:0), 4..11
  the H powers (two code words each, H^1 is 4 and 5), 12 the IV base bits 63:0, 13 the IV base
  bits 95:64, the policy, installed and key size (50 data bits); check bits at 882 + 8 i. q = 2
  (U = 626, 10 code words): 0..3 the key, 4..7 H^1 and H^2, 8 the IV base bits 63:0, 9 the IV
  base bits 95:64, the policy, installed and key size; check bits at 626 + 8 i.
* PN word (163 bits, 3 code words): code word 0 is bits 63:0 (``rx_lowest`` bits 63:0), check
  bits 170:163; code word 1 is bits 127:64 (``rx_lowest`` bit 64, ``tx_next`` bits 62:0), check
  bits 178:171; code word 2 is bits 162:128 (``tx_next`` bits 64:63, the window and ``xpn``,
  35 data bits), check bits 186:179.

Code (for a checker that computes check bits itself): data bit j of a code word (j = 0..63) has
the Hamming position p(j), the j-th integer from 3 up that is not a power of two (3, 5, 6, 7, 9,
..., 71). Check bit k (k = 0..6) is the XOR of the data bits whose position has bit k set; check
bit 7 is the XOR of all 64 data bits and check bits 0..6. Decoding computes the syndrome s (bit
k: stored check bit k XOR the recomputed one) and the parity P of all 72 stored bits: s = 0 and
P = 0, no error; P = 1 and s = 0, check bit 7 is wrong; P = 1 and s a power of two, that check
bit is wrong; P = 1 and s = p(j), data bit j is flipped back; any other case (P = 0 and s
nonzero, or P = 1 and s above p(63) = 71) is uncorrectable. In a shortened code word a syndrome
that names a data bit not stored is an error of three or more bits; it is reported as corrected
and leaves the stored bits as read (SECDED makes no promise beyond two bits).

Address fold. The row address (the context number c, zero-extended to 8 bits) and the word index
w of each code word are folded into its check bits, so that a word read from another row is
not a code word there: code word w of the word of context c is stored with its Hamming check
bits 0..6 XOR F and its check bit 7 XOR the parity of F, with F = (c >> (w mod 2)) XOR w, seven
bits (c bits 6:0 in the even code words, c bits 7:1 in the odd ones, each XOR the word index).
The word index is the code word's number i in the key word, and 64 + i in the PN word. Every
write folds the address it writes (``jice_ctx_ecc_fold`` in ``jice_ctx_pkg``, after the
encoder) and every read unfolds the address it asked for (before the decoder), both from
registers (the write's context, the read's context registered with the read). A word of row c'
read for row c (a read-address fault) then differs from a code word by an even number of check
bits, F(c) XOR F(c') in bits 0..6 and its parity in bit 7, and F(c) XOR F(c') is nonzero in code
word 0 or in code word 1 for every c' other than c (the difference d = c XOR c' has bits 6:0
or bits 7:1 nonzero): a syndrome with P = 0 and s nonzero, uncorrectable. Such a read is
therefore handled as a double-bit error (below) in the key RAM and in the PN RAM; the code
words of the word whose F agrees decode clean. A read-address fault together with a flipped
bit in the one code word that shows it can be miscorrected (SECDED's limit of two bits). Tested
in ``dv/unit/ctx`` (section "address faults") with a fault at the first and the last context.

Encoding: every write of a key word (install, zeroize one, zeroize all, the reset sweep and the
write-back of a corrected word) and
of a PN word (install, zeroize, the sweep, every PN update of the read-modify-write pipeline:
transmit PN after a protect start, receive next PN after a frame end, write-back of a corrected
word) computes its check bits in the cycle of the write. Decoding: on every read of a word whose
data is used, between the RAM output and the registers that take it, in the same cycle, so no
latency changes (formatter response 2 cycles after the request, frame start response 2 cycles,
frame end response 2 cycles, first egress beat of an inline frame unchanged). A purge read's word
is dropped and not decoded for the counters. Reads answered zero during a sweep do not use the
RAM and are not decoded. The key word of a frame start goes from the decoders to the PN unit
corrected but not masked, with the uncorrectable flag of each of its code words; the PN unit's
start decision takes these flags into the one AND that lets the key through (section "Timing").

Single-bit error (one bit flipped in a code word; several code words of a word may each have
one): the read uses the corrected data, bit-exact, and behaves as without the error.

* Key word: the corrected word is written back in a free cycle of the key RAM port (section
  "Write-back of a corrected key word" below), so a read taken after the write-back finds no
  error; a read of the word taken before it corrects the word again.
* PN word: the corrected word is written back by the pipeline's W stage (with the operation's
  own update if it makes one, else unchanged), so the next read finds no error.
* Counter: ``CTX_ECC_CORR`` (APB, read-only, 32 bits, saturating at 0xFFFF_FFFF, reset 0)
  counts the reads that corrected at least one code word and found no uncorrectable one: one per
  formatter read, frame-start key read, and PN read (protect start, frame end) whose RAM output
  was used, whatever the number of code words corrected in it. A key word read and a PN read in
  the same cycle count two. The counter counts corrected reads, not distinct errors: a write-back
  is not counted, a word read again before its write-back counts again, and a key word with a
  stuck bit counts once per read.

Write-back of a corrected key word (the PN word's is the W stage of its pipeline, section
"Inline frame start and frame end"):

* Take: a formatter read or a frame-start key read whose word is used (not a purge read, not a
  read answered zero), with at least one corrected code word and none uncorrectable, loads the
  corrected data bits and the context into the write-back register (``CtxDataBits`` bits: 850
  at zonal-gateway, 594 at body-controller; a clock-gated bank) in the cycle the word is at the
  RAM output, when the register is free, no key-load write to the same context is in that cycle
  (the word read before it is then stale), no sweep runs and no key purge is in the cycle. One
  word at a time: a correction found while the register is full is not kept; the word is
  corrected again at its next read and kept then.
* Write: in the first cycle in which the key RAM port has no other user, with check bits
  computed in that cycle. Port priority: key-load write, inline frame-start read, formatter
  read, purge read, write-back. The write-back never holds a read or a key-load write
  (``ctx_req_ready_o`` and the frame-start path do not look at it) and never takes the cycle of a
  purge read. Earliest: a read taken in cycle t has its word at the RAM output in t + 1 and its
  write-back in t + 2. The RAM output keeps the word last read (the wrapper's contract: a write
  returns no data), so the purge rules below are unchanged. No free cycle is guaranteed:
  formatter reads at one per cycle with frame starts could take every cycle, and the write-back
  then waits (the word is corrected at every read meanwhile). In the engine the formatter reads
  once per job, the crypto core takes a job per 2.5 cycles at best and frame starts come at most
  once per 3 cycles, so on average about a quarter of the cycles or more are free; no bound on
  the wait is measured.
* Drop (the register is zeroed, nothing is written): a key-load write to its context (install,
  zeroize one: the new word must stay), a sweep (zeroize all, the reset sweep) and the key
  purge. A dropped write-back is made again at the next read that corrects the word.
* A syndrome of a shortened code word that names a bit not stored (three or more flipped bits)
  is reported as corrected (above): its write-back stores the word as read with new check bits,
  after which the word reads clean (SECDED makes no promise beyond two bits).

Double-bit error (two bits flipped in one code word, or any uncorrectable syndrome) in a word
read for use:

* Formatter read: the record has ``ecc_error`` set and every other field zero (key, H powers,
  key size, installed) and the policy is zero; the formatter ends the job with ST_CTX_ERR
  ("Job formatter"); the corrupt key is never used.
* Inline frame start, key word (both directions) or PN word (protect): the start response has
  ``ctx_err`` set and the other start-error flags clear, the record has ``ecc_error`` set and no
  key or H (zero), no PN is consumed (a protect frame's PN word is not advanced; where the key
  word alone is uncorrectable and the PN word had a corrected single-bit error, the corrected PN
  word is written back unchanged in value); the inline port sends the frame with
  the CTX_ERR flag in its egress status ("Inline stream port", section "Errors").
* Frame end, PN word: ``replay_ok`` = 0 (the frame leaves with REPLAY_FAIL) and the PN word is not
  written: no PN update is made from a corrupt word.
* Every such read sets the interrupt status bit ``IRQ_STATUS.CTX_ECC`` (W1C; enable
  ``IRQ_ENABLE.CTX_ECC``). It is not counted in ``CTX_ECC_CORR``. An install's read of the PN
  word that it replaces is such a read: a double-bit error there raises ``CTX_ECC`` too, although
  the install then overwrites the word.
* Error capture: with each such read the store reports where it found the word on ``ecc_err_o``
  (registered with ``ecc_uncorr_o``): the word (key word or PN word), the first code word of it
  with an uncorrectable syndrome (its number in the layout above; a read-address fault shows in
  code word 0 or 1) and the context read. When both RAMs find one in the same cycle (a frame
  start, or two reads of different contexts) the key word's is reported. The register file
  keeps the first report in ``CTX_ECC_ERR`` (APB, read-only: VALID, PN_WORD, CODE_WORD, CTX)
  until the W1C of ``IRQ_STATUS.CTX_ECC`` reaches the core domain; the next report after it is
  kept (one in the cycle of the clear too). A report that comes after software read
  ``CTX_ECC_ERR`` and before its W1C is not kept: ``IRQ_STATUS.CTX_ECC`` is then set again with
  ``CTX_ECC_ERR`` not valid, and software finds the context by reading or reinstalling. Tested
  at the first and the last context by ``top_keys_ecc`` and ``top_keys_ecc_bc`` (and every report
  of the unit test's uncorrectable reads against the context and code word flipped).
* The corrupt word stays in the RAM until the next install or zeroize of the context (a zeroize
  all rewrites every word); every read of it reports the error again.

Test backdoor (testbench only: the product has no injection input or switch). A testbench flips
stored bits through the hierarchical path of the storage array and lets the next read find them.
Paths below the store's instance (``u_ctx`` in ``jice_top``; the unit test's ``dut``):

=================  =============================================================================
RAM and mapping    Storage array, word of context c, bit b
=================  =============================================================================
key RAM, flops     ``u_ram.u_ram.g_flops.g_row[c].u_row.bank_q[b]``
key RAM, ASAP7     ``u_ram.u_ram.g_macro.u_macro.g_row[R].g_col[K].g_mS.u_ram.u_model.mem_q[A][B]``
PN RAM, flops      ``u_pn.u_pn_ram.g_flops.g_row[c].u_row.bank_q[b]``
PN RAM, ASAP7      ``u_pn.u_pn_ram.g_macro.u_macro.g_row[R].g_col[K].g_mS.u_ram.u_model.mem_q[A][B]``
=================  =============================================================================

In the ASAP7 grid (``jice_ram_1p_asap7``, built with ``JICE_ASAP7_MACROS`` and the models of
``dv/tech/asap7``) a macro of MD words x MW bits holds column K = b / MW (bit B = b mod MW) of row
R = c / MD (word A = c mod MD); S is the macro's index in the wrapper's candidate list.
Zonal-gateway: key RAM S = 0 (``fakeram7_256x256``, MW = 256, one row, four columns), PN RAM
S = 4 (``fakeram_256x64``, MW = 64, one row, three columns: the wrapper's choice of the fewest
bits). Body-controller: key RAM S = 1 (``fakeram7_64x256``, one
row, three columns), PN RAM flops in both mappings (16 x 187 bits, at most 4,096). Mid (64
contexts, q = 2): key RAM S = 1, three columns; PN RAM S = 1 (``fakeram7_64x256``, one macro).
The macro's read-data output and the wrapper's hold register keep the last word read: a flip
shows at the next read of the word, not in a word already read.

Address-fault hook (testbench only): the unit testbench forces the address input of the RAM
wrapper (``u_ram.u_ram.addr_i``, ``u_pn.u_pn_ram.addr_i``) to another row in every read of a
chosen row, so that the read returns the other row's stored word as a read-address decoder
fault would; writes keep their address.

Formatter context reads
=======================

Three stages: request (the read takes the key RAM port), RAM (the word at the RAM output is
decoded), response register, with a skid register beside the response register. A read is taken
when the key RAM port is free for it (no key-load write and no inline frame start in the cycle;
during a sweep the read is answered zero without the port) and its word will find room in the
next cycle: the response register is free, or is taken in this cycle, or the skid register is
free and no earlier read's word is at the RAM output. ``ctx_req_ready_o`` therefore depends on
registers, on the frame start of the cycle and on ``ctx_rsp_ready_i`` (the formatter's
response ready does not depend on its request ready, so there is no combinational loop; the
Verilator builds of the top-level tests report none). The word is at the
RAM output in the next cycle and moves at once into the response register (valid 2 cycles after
the request) or, while the response register still holds the previous response, into the skid
register, whose word moves into the response register in the cycle the previous one is taken.
Each record goes with its usage policy for the formatter's policy check. Responses leave in read
order and none is lost under backpressure (assertion ``RspRoom_A``: a word at the RAM output
always finds a free register). Reads of a context being installed are served like any other:
before the install's write they return the old word, after it the new one; each read returns one
word whole. The response register is zeroed when the formatter takes it with no word behind it,
the skid register when its word moves on; each, while free, on the key purge.

Throughput: one read per cycle while the formatter takes every response in the cycle it is
offered and no frame start or key-load write takes the port; while a response is held, at most
two words wait (response and skid register) and the reads after them wait for room. Measured in
``dv/unit/ctx`` and ``dv/unit/ctx_bc`` (section "read rate", reads offered in every cycle): 200
reads in 200 cycles with every response taken at once; with responses taken at random in half
of the cycles, 96 (zonal-gateway) and 107 (body-controller) reads in 200 cycles. At the top level
(``make perf``, ``top_perf``, INFO) empty jobs back to back run at 5.295 cycles per job and
GMAC-only jobs of 64 bytes of AAD at 8.266 (5.304 and 8.193 with one read per 3 cycles): the
store no longer sets that rate. A one-off count through a probe bound into ``jice_ctx`` during
``top_perf`` (not part of the suite) found the formatter holding a context response in 42,427 of
112,673 cycles and the store waiting for that room, with a read offered, in 18,145; the
formatter takes a response only when the job can leave its IV-hash unit for the prepared-job
buffer ("Job formatter"), so the rate of those jobs is set there or behind it.

Inline frame start and frame end
================================

The PN unit runs a three-stage read-modify-write pipeline on the PN RAM:

* R (request taken): every frame start reads the PN word and its key word in the key RAM
  (priority over the formatter; during a sweep a start is answered from zero words without
  either read); a frame end reads the PN word. A key-load PN operation (install, zeroize one,
  KL_SET_TX_PN, KL_SET_RX_PN, KL_READ_PN) enters here too and reads the PN word it replaces or
  reports; the sequencer issues it only in a cycle whose previous cycle had no operation in C
  (``CS_PREP`` waits for that, at most 2 cycles, while frame starts and ends keep being taken),
  so its own cycle has no W write.
* C (next cycle): both words are at the RAM outputs and decoded (section "ECC"); the start
  errors, the PN (the transmit next PN, or the PN recovered from the SecTAG's 32 bits), the IV,
  the replay check and the new PN word are decided; the responses are registered. For a protect
  start the W stage takes the word read, the transmit next PN plus one and a flag that chooses
  between the two.
* W (next cycle): the new PN word (or the corrected word that was read, the transmit next PN
  chosen by the flag) is written with its check bits. A write in W is forwarded to the
  operation in C (which read the RAM one cycle before the write), so read-modify-writes of one
  context back to back are exact; an operation reads the RAM only in a cycle without a W write
  (single port).

M below is the last PN of the context's suite: 2^32 - 1 for GCM-AES (``xpn`` = 0), 2^64 - 1 for
GCM-AES-XPN (``xpn`` = 1). L is the word's lowest acceptable PN (``rx_lowest``), T its transmit
next PN (``tx_next``), W its window, B the key word's IV base.

Frame start (response 2 cycles after the request; at most one per 3 cycles; like every PN read
it is not taken in a cycle with a W write or a sweep write of the PN RAM, so it can wait one
cycle behind the write of an earlier start or end): the response carries the IV, the frame's
64-bit PN and the start errors, beside the key record.

Start hold (``inl_start_hold_o``): high in every cycle after which the store takes no frame
start for a reason outside the start pipeline, that is while ``CS_PREP`` waits to issue a
key-load operation (the operation's R slot follows it, with the key RAM write of an install or
zeroize one), while C holds an operation (a W write may follow: a protect start's transmit
PN, a frame end's update, an ECC write-back, a key-load operation's word) and while a frame end
request is offered (a frame end refused in one cycle goes before a frame start in the next,
below). It is a decode of registers (the sequencer's state, C's valid bit and the inline port's
request register), so the inline port can use it in its ready path: it takes no protected first
beat while the hold is high, and the start request of a first beat it takes finds the store
ready in the next cycle. The other refusals are the start pipeline's own (a start in C, the
response register not yet taken) and full frame FIFOs, which the port's count of its own frames
foresees (``StartHoldAnnounced_A``). The first cycle of zeroize all refuses frame ends only
(their mark would miss the frame being popped); a start taken in it is answered from zero words
like every start during the sweep.

Frame end (response 2 cycles after it is taken, taken at most ``InlEndWaitMax`` = 4 cycles after
the port first offers it, so answered at most ``InlEndRspLatency`` = 6 cycles after the request;
both constants in ``jice_inl_pkg``, the premise of the inline port's validate hold, "Inline
stream port", section "EgressDelay"). The store refuses a frame end in the R slot of a key-load
operation or the first cycle of zeroize all, in a W write or sweep write of the PN RAM (unless
the frame is marked stale: it reads nothing), while the previous frame end is in C or its
response is not taken, and in a cycle in which it takes a frame start. Frame starts go first in
the first cycle a frame end is offered (their ready stays a decode of registers and the request
for the formatter's key RAM port); a frame end refused once goes before a frame start
(``end_first``). The bound, for the port's requests (its request register offers the next frame
end no earlier than 2 cycles after the previous one was taken, ``EndOfferSpacing_A``): let the
request be offered first in cycle t. The previous frame end refuses it only in t (its response,
its W write). From t + 1 on no frame start is taken while the end could be, so a take in a cycle
from t + 1 on is the end itself or a key-load operation; the sequencer issues those only after a
cycle with an empty C and at least 5 cycles apart (a PN operation's R slot to a zeroize all's
mark; 7 between two R slots). W writes in t + 1 and t + 2 come from takes in t - 1 and t; one in
t + 3 or t + 4 would need a key-load operation taken in t + 1 or t + 2. The longest run is a
frame start taken in t, the operation's R slot in t + 1, the start's W write in t + 2 and the
operation's in t + 3: the end is taken in t + 4 (``EndWaitBound_A`` in ``jice_ctx_pn``,
``EndRspInTime_A`` in the port). Without the rule, the next frame start after those writes
would hold the end once more, and further starts between later key-load operations longer.

* CTX_ERR alone when the key word or the PN word has an uncorrectable error (section "ECC"),
  in both directions (a validated frame needs the PN word for its suite and its recovery);
  else NO_KEY alone when the context holds no key; else POLICY_FAIL when the usage policy
  forbids inline frames (``allow_inline``) or the direction (protect: ``allow_encrypt``,
  validate: ``allow_decrypt``), and, when protecting, PN_EXHAUST when T = M + 1 (``tx_next`` bit
  32 for GCM-AES, bit 64 for XPN), each as it applies.
* A frame without a start error (a frame with crypto work) gets the key, key size and H powers,
  its PN and IV = B XOR (0^32 || PN):

  - protect: PN = T, and the store writes T + 1 (after PN M the next PN is M + 1: exhausted).
    The SecTAG carries PN[31:0]; for XPN the upper half is never sent, and because T only
    grows through 2^32 (a carry into bit 32), a PN is never used twice across that boundary.
  - validate, GCM-AES: PN = 0^32 || the request's 32-bit PN.
  - validate, XPN (IEEE 802.1AE-2018, the recovery of the PN's most significant bits from the
    lowest acceptable PN): with p the request's 32-bit PN, PN = (L[63:32] + c) mod 2^32 || p,
    where c = 1 when p < L[31:0] and c = 0 otherwise. The recovered PN is L's epoch or the one
    above it, and at or above L except where no epoch above exists (L[63:32] = 0xFFFF_FFFF with
    c = 1, or L = 2^64): that frame's PN comes out below L and fails the replay check at its
    frame end. The recovery uses L as read at the frame start; the replay check at the frame
    end uses L as it is then.

  A frame with a start error gets no key and no H (zero record, the ``installed`` bit as stored;
  with CTX_ERR the record has ``ecc_error`` set and ``installed`` clear), a zero PN and a zero
  IV, and writes nothing but a corrected PN word, so it consumes no PN.
* The inline response register is zeroed when the inline port takes it.

Frame end (validated frames with crypto work, in frame order; response 2 cycles after the
request; at most one per 3 cycles, one cycle later when it meets a frame start): the request's
PN is the 64-bit PN of the start response. The replay check passes when PN >= L and PN is not
0 (a 65-bit compare; L is at least 1 for every installed context). When ``ok`` is set and the
check passes, L becomes max(L, PN + 1 - W) (the state of IEEE 802.1AE's replay protection: the
lowest acceptable PN is the highest valid PN + 1 less the window). The candidate
K = max(0, PN + 1 - W) is formed at the frame start from the start's PN and the window it read,
one cycle after C, and queued with the frame in the frame FIFO, so the frame end makes two
compares on the word it read (PN >= L, K > L) and no addition. A PN word with an uncorrectable
error fails the check and is not written. With the recovery above and a window of at most 2^30
(installs of XPN contexts with a larger window are refused), a frame whose 32-bit PN is within
2^32 - 2^30 above L[31:0] modulo 2^32 is placed in the right epoch.

Key-load PN operations in the pipeline (V = max(1, NEXT_PN)):

* Install, zeroize one: the whole word is written (install: table above; zeroize: zero). The
  word read is the replaced word (below).
* KL_SET_TX_PN: T := max(T, V); KL_SET_RX_PN: L := max(L, V). On a context with ``xpn`` = 0
  and NEXT_PN of 2^32 or more nothing changes and the answer is KLR_BAD_PN (the corrected word
  is written back if the read corrected it).
* KL_READ_PN: the word read (corrected and written back if the read corrected it).
* A PN word with an uncorrectable error: KLR_ECC_ERR, nothing written, ``ecc_uncorr_o``.
* The W stage holds the word after the operation; the key-load response takes ``xpn``,
  ``tx_next`` and ``rx_lowest`` from it in the next cycle.

Frames in flight across a key-load write ("Inline stream port", section "Receive replay state"). A
validated frame with crypto work queues its context in the frame FIFO (``jice_ctx_frames``,
``InlFrames`` entries; frame starts wait while it is full); its frame end pops it, in frame
order (asserted: the end's context is the head's). The write of an install or zeroize one of
context C marks, in its cycle, every queued frame of C (a parallel compare of the entries; a
frame queued in that cycle included): these frames started before the write and used the old
key. The same write reads the PN word it replaces and keeps its lowest acceptable PN in the
replaced-state register (the window's part is already in each frame's queued candidate). A
marked frame end does not read the PN RAM: it is checked against the replaced state and updates
it (so the old key's frames see each other's updates), never the
PN word of the new key. Zeroize all marks every queued frame and clears the replaced state:
those frame ends fail (``replay_ok`` = 0) and update nothing. A replaced word with an
uncorrectable error leaves no replaced state either. The key-load response waits until no
marked frame is left (section "Drain after the write"), so the register serves one operation at
a time.

Key-load operations
===================

One operation at a time; a new request is taken only when the previous one has been answered,
so responses are in request order. Checks when the request is taken, in this order: OP 6 or 7
gives KLR_BAD_OP; for every operation but KL_ZERO_ALL a context number not below NumContexts
gives KLR_BAD_CTX; for KL_INSTALL a key size not built (value 3, or its AesKeySizes bit clear)
gives KLR_BAD_SIZE, with XPN = 0 a NEXT_PN of 2^32 or more gives KLR_BAD_PN, with XPN = 1 a
REPLAY_WINDOW above 2^30 gives KLR_BAD_WINDOW. A request refused there answers in the next cycle
and changes nothing. The PN operations learn the suite from the PN word: their KLR_BAD_PN (a set
above 2^32 - 1 on a context of 32-bit PNs) and KLR_ECC_ERR come from the PN pipeline ("Inline
frame start and frame end") at the normal response cycle.

Install (cycle 0: request taken):

1. Cycle 0: key (unused bits cleared), key size, IV base (SCI || 0^32, or (SSCI || 0^64) XOR
   salt), suite, replay window, initial PN and policy into working registers; the H-power unit
   starts. The context keeps serving its old word. The install's PN word (``tx_next`` P,
   ``rx_lowest`` max(1, P - W)) is formed from the working registers while the powers are
   computed.
2. The lent AES slot computes H = E(K, 0^128); then H^2..H^q in rounds through the lent
   multiply: round r (base b = 2^(r-1)) sends H^b x H^j for j = 1..min(b, q - b) back to back and
   receives them in order, so the products of a round are in the pipelined multiplier together
   (q = 4: H^2; then H^3 and H^4 together; q = 8: H^5..H^8 in the third round). ceil(log2 q)
   rounds, q - 1 products.
3. The cycle after the powers are done, the cycle after it (``CS_PREP``) waits until the PN
   pipeline's C stage is empty, so that the next cycle has no W write (at most 2 cycles:
   C holds at most a start and an end in any 3 cycles); write cycle W, three cycles after the
   last product on an idle engine, up to two more behind frame starts and ends: the key word (key, powers, IV base, policy, installed, key size, check bits)
   into the key RAM, the PN word (section "Context word layout") into the PN pipeline, which
   reads the replaced PN word; the queued validated frames of the context are marked; the
   context's threshold flag is cleared and, when P is at or above the threshold of the suite,
   its threshold event is raised (section "PN threshold events"). The key and power working registers are zeroed. Reads taken from W + 1 on return
   the new word.
4. Drain (below) from W + 1; the key purge pulse, then KLR_OK.

Zeroize one: the request registered in cycle 1, ``CS_PREP`` in cycle 2, the write of a zero key
word and a zero PN word in cycle 3 (W; up to cycle 5 behind frame starts and ends), the frames
marked, the context's threshold flag and pending event cleared, then
the drain. Jobs and frames that read the context before the
write finish with their copy of the key; reads after it return installed = 0 (jobs end with
ST_NO_KEY, frames with NO_KEY).

Zeroize all, and the sweep after reset: one zero key word per cycle for contexts 0..N-1 from
cycle 1, the zero PN words two cycles behind (after the last PN write of any operation taken
before), every queued validated frame marked in cycle 1. From cycle 1 until the last PN write
(N + 2 cycles) every formatter read and frame start is answered with the zero word without using
the RAM, at the full rate, so no read is held and none returns an old key; frame ends of frames
that started before are marked (no RAM access, no update, ``replay_ok`` = 0). The RAM contents
are never relied on before they are written. Zeroize all then drains like the others.

The reset sweep has no response. Registers without reset (the key RAM output, the response
registers, and outside the store the idle key and H registers of the formatter, crypto core and
inline port) keep through a reset what they held before it, so the sweep ends the way an
operation does: after the N + 2 sweep cycles, one cycle with a purge read of context 0 (lowest
priority; a requester's read, which also returns a word written by the sweep, may take the port
instead), then one cycle of ``key_purge_o``. The sweep takes N + 4 cycles from the first clock
edge after reset release (260 at 256 contexts, 20 at 16); ``kl_busy_o`` is high during it and no
key-load request is taken, so the first key-load response comes after this key purge.

PN operations (KL_SET_TX_PN, KL_SET_RX_PN, KL_READ_PN): the request registered in cycle 1,
``CS_PREP`` in cycle 2, the operation enters the PN pipeline in cycle 3 (R; up to cycle 5 when
C held a frame start or end, see above), is decided in R + 1 (C) and its word is in W in R + 2,
from where the response takes the PN state; the response is valid from R + 3 (cycle 6 on an
idle engine, at most 8). No key word is written, nothing is marked, no drain and no key purge:
frames and jobs keep flowing (a frame start or end waits one cycle for the operation's R slot,
and a start or end one more for its W write). A KL_SET_TX_PN that leaves T at or above the
suite's threshold raises the threshold event at once if the context has not had it since its
install.

A PN operation and the frames of its own context are ordered by the operation's R slot, as in
any read-modify-write of the pipeline: a frame start or end taken before the R slot is applied
first (its W write reaches the operation's C stage through the forwarding, or was written before
the slot), one taken after it sees the operation's word (none is taken in the slot). So a
protect start taken before the slot takes T and a KL_SET_TX_PN then leaves max(T + 1, V); one
taken after it takes max(T, V). A frame end before the slot checks against L and may raise it to
K, and a KL_SET_RX_PN then leaves max(L, K, V); one after it checks against max(L, V) (the final
L is the same either way, only the replay check of that frame differs). The response carries
the word after the operation, so it already includes the frames ordered before it. This rule is
built and asserted as part of the pipeline (``SetInSlot_A``, ``SetPortFree_A``); the unit test
runs PN operations only while no frame of their own context is in flight (listed in "Known
issues").

Zeroize all and the reset sweep clear every threshold flag and pending event.

``kl_busy_o`` is high from a request's acceptance until its response and during the reset sweep.

Drain after the write
=====================

After the write the store answers only when every job and frame that read the old word has
finished, and no register of the store holds the replaced word. Only the operation's own
context is waited for (zeroize all: every context):

* Jobs: in the cycle after the write (zeroize all: after the first sweep write) the store takes a
  snapshot of ``ctx_busy_tags_i``, the formatter's job tags whose context read was taken before
  that cycle and whose context is ``ctx_busy_query_o`` (every context with ``ctx_busy_all_o``).
  Each snapshot bit clears for good when the tag's bit drops (the tag was released, its job result
  has left the crypto core). Jobs that read after the write use the new word and do not join.
* Frames: the open-frame FIFO (``jice_ctx_frames``, ``InlFrames`` entries) holds the context of
  every frame with crypto work whose start the store answered (the key left for the inline
  port), until its result leaves the crypto core (``inl_res_done_i``, the core's inline result
  handshake, one per such frame, in frame order: it pops the oldest entry). In the cycle after
  the write (zeroize all: the second sweep cycle) the entries of the operation's context are
  marked (every entry for zeroize all), by a parallel compare of the entries; each mark leaves
  with its entry. Frames of other contexts are not waited for. The inline port holds at most
  ``inl_max_frames`` frames (16 at 128 bits), so the FIFO never stops a frame start in the
  engine; a full FIFO holds starts back.
* Frame ends: the validated frames marked at the write (section "Inline frame start and frame
  end") until their frame end, as the replaced receive state serves them.
* Purge: the cycle after the write has no key-load write, so a key RAM read takes the port in it
  (a requester's read, or else a purge read of the operation's context, context 0 for zeroize
  all, which has the lowest priority): the RAM output (the wrapper's read-data hold, and the
  macro grid's hold register) then holds a word written after the operation. The key RAM is
  built with ``ReadAllRows``: in a macro grid of several rows (a configuration with, for
  example, 128 contexts) every read enables every row, so this one read also replaces the
  output of every macro, not only of the row read. The response
  registers are zeroed when taken, and the jobs and frames that took an old word are among those
  drained; the working registers are zeroed at the write.
* Key purge: when the drain is complete, ``key_purge_o`` is high for one cycle (a decoded state
  register), and the response follows in the next cycle. On it every unit clears its holding
  registers that can hold key or H bits and hold no work in flight (the contract of the
  integration: AES stage registers and key windows of idle stages, lent-slot registers, GHASH
  power registers of idle sets, the formatter's and the inline port's key and H registers). The
  store itself zeroes the working registers (key, H powers) and its free response registers on
  it. After a zeroize response no register of the store holds the erased key or H.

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
lent AES slot latency (transfer to ``hkey_aes_res_valid_i``), LM the lent multiply latency
(transfer to ``hkey_mul_res_valid_i``), X the last lent-slot result of the install, W the write
cycle (its R slot: install X + 3, zeroize one 3 on an idle engine, 1 or 2 cycles later when
the PN pipeline's C stage held a frame start or end in the cycle before, section "Key-load
operations"; likewise the R slot of a PN operation), R the release of the last job of the
context that read before W (zeroize all: of any context, read in or before cycle 1), D the
result of the last
frame with crypto work of the context that started before W (zeroize all: of any context,
started in or before cycle 0), E the frame-end transfer of the last such validated frame.

==============  ==========================================  ====================================
Operation       Idle engine, slots ready                    Under traffic
==============  ==========================================  ====================================
refused         1                                           1
install         LA + ceil(log2 q) LM + q + 7                max(W + 4, R + 4, D + 3, E + 3)
zeroize one     7                                           max(W + 4, R + 4, D + 3, E + 3)
zeroize all     N + 6 (262 at 256 contexts, 22 at 16)       max(N + 6, R + 4, D + 3, E + 3)
PN operation    6 (KLR_BAD_PN and KLR_ECC_ERR too)          R slot + 3: 6 to 8
==============  ==========================================  ====================================

Under traffic X is later than in the idle case by the cycles the crypto core takes to grant the
lent slots (the AES slot comes after inline items, the multiply shares the GHASH lend port with
the formatter's IV hashes). The crypto core bounds those waits ("Crypto core", section "Lent
slots under inline traffic"): the lent AES slot waits at most the rest of one inline frame
(F - 1 cycles, F the items of the longest inline frame: 1,028 for 16,383 bytes at
zonal-gateway), and each of the q - 1 lent multiplies at most q inline frames (q F cycles), or
2 q F behind the formatter's IV hashes in the round robin of the lent GHASH port. These waits
count one inline item per cycle at the AES input, which holds at the unrolled AES only. There,
under inline traffic of any kind, with no look-aside job of the context in flight, an install
answers within

  (idle figure) + (F - 1) + (q - 1) q F + 2  cycles (2 (q - 1) q F with IV hashes waiting)

(the 2 for the write's wait for an empty C stage) at zonal-gateway: 79 + 6 + 84 + 2 = 171 cycles
for back-to-back 64-byte protected frames (F = 7), about 13,400 for frames of 16,383 bytes. At the iterative AES an item enters only when a slot of the round
unit is free, so the waits last longer than the formula's cycles, and no bound is derived for it:
installs at body-controller under back-to-back 64-byte protected frames (idle figure 69, F = 7, q =
2, where the formula gives 89) answered after 95 to 128 cycles in a run outside the project's tests;
no make target measures it (``known-issues.rst``). Look-aside jobs have no such bound: they stay
below the inline stream (the specification's strict priority), so R, and with it the install of a
context that a look-aside job read before W, can wait as long as inline frames keep the crypto
core's input busy. Zeroize operations use no lent slot and are bounded by R, D and E alone. R, D and
E are bounded by the remaining time of the longest job or frame of the context in flight at the
write: a job of 64 KiB AAD and 64 KiB text streams for about 8,200 items plus its read and core
latency, longer when the write DMA is back-pressured; a 16,383-byte frame takes about 1,024 beats
plus the inline latency (about 72 cycles at zonal-gateway) and its frame end a few cycles more.
Nothing else waits: the write waits only for an empty C stage (at most 2 cycles, behind the
frame starts and ends taken before it; ``PrepWaitBound_A``), it holds frame starts and ends for
its R slot and frame starts for its W write (both announced by the start hold), and reads never
wait for an operation. The unit test checks every response against these formulas exactly,
with the R slot found from the cycles in which the store took a frame start or end.

The lent AES request (``hkey_aes_valid_o``) rises in cycle 1, from the H-power unit's state
register. In cycle 0, the cycle the install is taken, ``hkey_aes_soon_o`` announces it to the
crypto core, whose clock gate (closed after four quiet cycles on an idle engine) opens for
cycle 1, so the request is taken at once ("Crypto core", "Clock gating"; without the
announcement the gate opened in cycle 2 and an idle install took one cycle more).

Measured in the unit test (``dv/unit/ctx``, ``dv/unit/ctx_bc`` and their ``_macro`` variants,
stand-in latencies LA = 56 and LM = 6 at zonal-gateway as the core's AES-256 pipeline and GHASH
lend path, LA = 90 and LM = 4 at body-controller): install 79 cycles idle at zonal-gateway
(56 + 2 x 6 + 4 + 7), 103 at body-controller; zeroize one 7; zeroize all 262 and 22; two products
of a round in flight together at q = 4; an install of one context with frames of another open
for 2,000 cycles: 82 cycles in the zonal-gateway run (seed 51; the lent slots' random ready, each
run checked against max(X + 7, ...) with the X of the run), 103 at body-controller; a zeroize
all with those frames open: about 1,930 to 1,990 cycles (D + 3). Inside the engine LA and LM are
those of ``jice_gcm_core`` ("Crypto core": the lent AES result leaves with the AES output,
LA = 56 at zonal-gateway; a raw product takes the spill register and the multiplier,
LM = L + 2 = 6; at body-controller the iterative AES, idle, gives LA = 4 Nr of the installed
key's size, 40 for AES-128 and 56 for AES-256, and LM = 4): ``top_keys_hpow``
(``dv/top/top_keys_hpow``, part of ``make test``) measures an idle install of AES-128, -192 and
-256 at 79 cycles each, as the table gives, and ``top_keys_hpow_bc`` one of AES-128 at
40 + 4 + 2 + 7 = 53 and of AES-256 at 56 + 4 + 2 + 7 = 69; both check it exactly.
Installs under back-to-back 64-byte inline frames are measured by ``top_inline_install`` against
the bound above.

PN threshold events
===================

The store raises a warning per context when its transmit PN approaches the end of its suite, so
that software can rekey in time (IEEE 802.1AE leaves the threshold to the key agreement entity).
Two thresholds, from the registers (core-domain copies, "Registers"): ``pn_thresh_i``
(``INL_PN_THRESH``, 32 bits, reset 0xC000_0000) for contexts of 32-bit PNs and ``xpn_thresh_i``
(``INL_XPN_THRESH_HI`` || ``INL_XPN_THRESH_LO``, 64 bits, reset 0xC000_0000_0000_0000) for XPN
contexts. Each context has a flag ``warned``, cleared by every install and zeroize of it (and by
zeroize all and the reset sweep).

* Event: a PN of the context at or above its suite's threshold, on a context whose flag is
  clear: a protect frame start with crypto work whose PN (the one it takes) is at or above the
  threshold; an install whose initial PN P is (the install warns at once); a KL_SET_TX_PN that
  leaves T at or above it. The flag is then set, so the event fires once per key whatever the
  PNs that follow; a threshold lowered later applies from the next such PN on. A frame with a
  start error takes no PN and raises nothing.
* Pending: the event sets the context's bit in a pending bitmap (NumContexts bits). The store
  reports the pending contexts one at a time on ``pn_event_valid_o`` / ``pn_event_ctx_o``
  (valid/ready, a register loaded from the lowest-numbered pending bit, which is cleared when
  loaded); the register file takes a context when ``INL_PN_CTX`` is free, so no context's warning
  is lost, whatever the number of contexts that reach their threshold together. A zeroize or
  install of a context clears its pending bit (a context already in the report register is
  still reported).
* Timing: the compare runs in a stage behind the PN pipeline's W stage (the PN that W writes,
  or takes, and the threshold are registered, then compared), so the threshold adds no logic to
  the start decision; the pending bit is set 2 cycles after W, and the report register loads in
  the cycle after that when it is free: a protect start taken in cycle t that reaches the
  threshold is reported from cycle t + 5 (``dv/unit/ctx`` checks the event, not this cycle).

Copies of keys and H
====================

Every register that holds key or H bits, and when it lets them go:

* install working registers (key, H powers, each a clock-gated bank): zeroed in the write cycle,
  during the reset sweep and on the key purge;
* key RAM output (the wrapper's read-data hold, and with the ASAP7 mapping the output of every
  macro of the grid): replaced by the purge read after every write, the writes of the reset
  sweep included; the ECC decode between it
  and the response registers is combinational (no copy);
* formatter response register, formatter skid register, inline start response register
  (clock-gated banks): zeroed when their word leaves (the response registers when taken with no
  word behind them, the skid register when its word moves into the response register) and,
  while free, on the key purge; a frame with a start error and a record with an uncorrectable
  word receive no key (the inline start response register also holds the frame's IV, which
  carries the IV base and with it the salt of an XPN context: zeroed with the record); a word
  in the skid register belongs to a read taken before it, so a job
  whose read returned a replaced word is among those the drain waits for;
* ECC write-back register (a clock-gated bank: the corrected key word, SCI and policy of one
  context): zeroed when written back and when dropped (a key-load write to its context, a sweep,
  the key purge), so after an install, a zeroize or the reset sweep it holds no replaced word;
* outside the store: the lent-slot paths of the crypto core (the AES pipeline, the GHASH lend
  spill register), the formatter's AES operand, H-power and IV-hash registers, and the crypto
  items in the core and the inline port: the drain waits for the work that carries them, and the
  key purge clears the idle ones (documents "Job formatter", "Crypto core", "AES pipeline" and
  "Inline stream port").

Clock gates (``jice_clk_gate``, ``test_en_i``): the request bank (SCI, window, initial PN,
policy, key size), the key working register, each H-power register, the formatter response
register, the formatter skid register, the ECC write-back register, the inline start response
register, the PN unit's C-stage and W-stage banks, the
replaced-state register and, inside ``jice_ram_1p``, the read-data register of both RAMs (the
hold register of the macro grid); each enable is a load condition from registers or the request
handshake. Control state stays on ``clk_i`` with reset.

Timing
======

Extended PNs put 64- and 65-bit arithmetic into the PN pipeline. Where it sits: the XPN recovery
(a 32-bit compare p < L[31:0] and the increment L[63:32] + 1, side by side, then a 2:1
multiplexer and the IV's XOR) and the 64-bit increment of T are in C after the PN word's
decode, like the 33-bit increment and replay sum before; the frame end's two 65-bit compares
(PN >= L, K > L) are in C, and its candidate K = PN + 1 - W is computed from registers in the
cycle after the frame start's C, not after the RAM; the sets' max() is one 65-bit compare in C;
the threshold compares are in their own stage behind W. The address fold adds one XOR input to
each check bit before the decoders (the read's fold comes from its context and two parities
registered with the read). Measured with ``make synth UNIT=ctx`` and ``CONFIG=bc`` after these
changes (document "Synthesis and timing", section "Units", with the figures before them):
+275.5 ps register to register at zonal-gateway (+379.4 before the fold and the ECC capture,
with extended PNs already in) and +445.0 ps at body-controller (+393.3). The worst path at
zonal-gateway is the key RAM's read flag, the hold multiplexer, the fold, a key code word's
decoder, the start decision and the open-frame FIFO's marks; the pipeline is not split after the
decode (the frame start's response is on the first-beat budget), so the 400 ps margin below is
not kept at zonal-gateway. The figures below are older (before extended PNs).

The frame start is on the inline port's first-beat budget (context read 2 cycles, section
"Latency and priority" of "Inline stream port"), so the key word read in R is decoded and the
start decided in C with no cycle added. Three choices keep that cycle short:

* The key word reaches the PN unit corrected but not masked, with the uncorrectable flag of each
  code word. The start decision that lets the key through (``crypto``: installed, no flagged code
  word in the key word nor, protecting, in the PN word, policy, not exhausted) is one AND of
  those terms; no OR over the code words and no mask of every key bit sit in series before it.
  The formatter's record is still masked in the key RAM unit (its path ends at the response
  register).
* The transmit next PN plus one is computed from the PN word alone and registered beside it in
  W with the flag ``crypto && protect``; W chooses between the two (a 2:1 multiplexer before the
  check-bit encoder and the forwarding to C). The start decision therefore ends at one flop
  instead of driving the carry chain of the increment.
* The replay check PN + window >= rx_next is the sign of PN + window + ~rx_next + 1: one
  carry-save stage and one 35-bit carry chain, instead of an adder followed by a comparator.

The store keeps at least 400 ps of setup slack before placement for the wires and buffers
that placement adds. Measured with ``make synth UNIT=ctx CONFIG=zgw`` and ``CONFIG=bc``
(``syn/run_synth``: ``jice_ctx`` alone, the stock flow's synthesis step, OpenSTA at the slow
corner, ideal clocks, no wire load, 2,000 ps core clock), worst register-to-register setup slack
of the core clock:

================  ===========================  ===========================
Configuration     Before the three changes     With them
================  ===========================  ===========================
zonal-gateway     +156.2 ps                    +490.2 ps
body-controller   +282.7 ps                    +505.6 ps
================  ===========================  ===========================

Before, the worst path ran from the key RAM's read flag through the read-data multiplexer, the
decoder of a key code word, the OR over the 14 flags, the start decision and the increment's
carry chain into the W word (about 1,800 ps); the replay check's adder and comparator from the
PN RAM came next (about 1,740 ps). With the changes the worst paths at zonal-gateway are the
start decision into the push of the two frame FIFOs (``jice_ctx_frames``). The whole engine
(``syn/run_synth top zgw``) was not synthesized again after the change. With the skid register,
the ECC write-back register, the read ready through ``ctx_rsp_ready_i`` and ``hkey_aes_soon_o``
(same flow, port delays 30 % of the period): zonal-gateway +483.3 ps register to register and
with port delays, the same worst path as above, 39,773 cells, 61.1 kGE of standard cells (6,485
flops, 15 ICGs); body-controller +568.2 ps register to register, +541.5 ps with port delays
(``kl_req_i`` through the install check to ``hkey_aes_soon_o``), 37,703 cells, 57.2 kGE. The
read ready's path from ``ctx_rsp_ready_i`` into the key RAM's request and address is not the
worst path at either configuration.

Checks
======

Concurrent assertions on every handshake (kl_req, kl_rsp, ctx_req, ctx_rsp, frame start and end,
hkey_aes, hkey_mul), lent-slot results only while requests are out (results never outnumber
requests), at most one key RAM user per cycle (key-load write, frame start, formatter read, purge
read, ECC write-back), a free response or skid register for every word at the RAM output, the
skid register holding a word only behind the response register, the write-back context in
range, the lent AES request announced in the cycle before it rises (unit testbench), no inline
read during a write, no PN read in a cycle with a PN
write, the key word of a start aligned with it, frame ends only with a queued start, the response
registers free when loaded, no W write during a sweep, the key RAM output read after the last key
RAM write whenever the store is idle and at every key purge (a flag set by every write, cleared by
every read, set by reset), no key-load request taken and no response before the first key purge
after reset, the response only after the drain, the install write only after the powers, a stable
query during an operation, the snapshot only shrinking, the open-frame count without overflow or
underflow, zero working registers between operations, every request taken (key-load write, frame
start, frame end) in the PN pipeline slot the next cycle as itself, address ranges, and one key-load
operation at a time; PN pipeline: every key-load operation in C the cycle after R with its
operation code, the result of a PN operation in W two cycles after R and in the response cycle,
no key RAM write during a PN operation, a key-load operation issued only after a cycle with an
empty C stage and ``CS_PREP`` at most 3 cycles long (``SetAfterEmptyC_A``, ``PrepWaitBound_A``),
every refused frame start announced by the start hold in the cycle before or refused by the start
pipeline itself (``StartHoldAnnounced_A``), a start taken in the first cycle of zeroize all
answered from zero words, a replay candidate queued for every validated frame and
present at its frame end (the candidate FIFO never full at a push), a frame end's PN that of its
start (``EndPnOfStart_A``: the queued candidate formed again from the end's PN and the window, a
frame not marked stale, exact while PN + 1 > window); frame FIFOs: a push only into the free
entry at the write pointer; threshold events: the report
stable while not taken, contexts in range, a pending bit only with its flag set, the priority
tree's choice pending with no lower-numbered pending context; register file: one event held at
a time. Elaboration checks, each message naming the field: ``Cfg.NumContexts`` 1..256,
``Cfg.AesKeySizes`` nonzero, ``Cfg.GhashLanes`` 1..8, ``Cfg.MaxJobs`` 1..32, ``InlFrames`` 4..255,
word width, the address fold (seven Hamming check bits, at most 8 context bits, fewer key code
words than the PN word's index base) and the code-word count of the ECC report.

Tests
=====

``dv/unit/ctx`` (zonal-gateway) and ``dv/unit/ctx_bc`` (body-controller), and ``ctx_macro``,
``ctx_bc_macro`` and ``ctx_mid_macro`` (the mid-range test configuration, where the PN RAM is on a
fakeram7_64x256), built with ``JICE_ASAP7_MACROS`` and ``JICE_ASAP7_CELLS``: key RAM and, where it
is over 4,096 bits, PN RAM on the macro models of ``dv/tech/asap7``, clock gates on the ICG cell
model; the bench fails when the models are not below the store. ``jice_ctx`` runs with stand-ins of
the formatter (job tags, reads, the tag vector as specified above), of the inline port (frame
starts, results, frame ends) and of the lent slots (the reference model's AES and GF(2^128)
multiply, fixed latencies, random ready), all written from the interface contracts. Expected values
come from the specification through a model of context versions: a read taken in cycle t returns the
newest version whose operation was taken before t if that operation had answered, else that version
or the one before, always one version whole (key, key size, H powers of the reference model, policy;
SCI, PN and flags for a frame start); a frame end is checked exactly against the receive state of
the version its frame started with. Sections: reads during the reset sweep; idle latencies of every
key size, zeroize one, zeroize all and every refused request (operations 6 and 7, contexts out
of range, key sizes not built, an initial PN of 2^32 for 32-bit PNs, an XPN window of
2^30 + 1); the read rate (reads offered in every
cycle: one per cycle with every response taken at once, checked exactly; with random backpressure,
reported); 300 random operations (installs of both suites with random SCI or SSCI and salt, policy,
window and initial PN near 0 and near 2^32, and for XPN just below 2^32 and near 2^64, zeroize
one, zeroize all, refused requests, installs queued behind an install whose powers are being
computed) under random reads and frames on six contexts, with single-bit errors
flipped into the key words of those contexts (at most one per code word) so that write-backs race
with installs and zeroizes (a write-back of a replaced word would bring an old version back);
protected frames back to back on one context up to exhaustion and after a new install; frame ends
with chosen PNs against windows 0 and 4; XPN: six PNs across 2^32 (0xFFFF_FFFD to
0x1_0000_0002, consecutive, none reused), the last PN 2^64 - 1 then PN_EXHAUST, the last 32-bit
PN 2^32 - 1 then PN_EXHAUST, installs at the first and last legal PN and window of each suite
and the first illegal one (the PN state checked after each); XPN recovery with the lowest
acceptable PN at 0x1_FFFF_FFE0 and 0x1_FFFF_FFF6 (32 bits at it, just below it, into the next
epoch at 0x0000_0005, just above it; the recovered PNs checked against values typed from the
specification) and at the top epoch 0xFFFF_FFFF_0000_0010 (no epoch above: the frame fails);
PN operations (a zeroized context reads zero, sets below the current value change nothing, 0
counts as 1, 2^32 refused on a 32-bit-PN context, 2^32 - 1 and 2^64 - 1 accepted, a set on an
exhausted context, refused contexts and operations, a corrected and an uncorrectable PN word)
and 40 PN operations answered 3 cycles after their R slot (6 to 8 cycles) while frames of four
other contexts run; threshold
events at 0x1000 (32-bit PNs) and 2^33 (XPN) once per key, a set above the threshold once, eight
installs above it pending while the register file takes none, then all reported; frames in flight across an install of their context
(checked against the replaced state); an install of one context while long frames of another are
open (answers at its idle latency) and a zeroize all that waits for them; ECC (one and two flipped
bits in every code word of a key word and of a PN word through the backdoor above: corrected reads
bit-exact and counted on ``ecc_corr_o``, a single-bit error of a key word found by a formatter read
or by a frame start counted once and gone at the next read and frame start (written back),
uncorrectable reads answered with ``ecc_error``, CTX_ERR or a failed frame end and flagged on
``ecc_uncorr_o``, never written back (a third read finds them again), PN words scrubbed by the next
access, the word rewritten by the next install); ECC write-back under traffic (reads with
backpressure and frame starts on five other contexts, one error per code word of a key word: one
corrected read per error, none at a read 40 cycles later; then reads of the context in every cycle
keep the port busy while an install of it drops the waiting write-back, counted through a probe, and
later reads return the new word); address faults (a read of the first context's row returns
the last context's stored word and the other way round, in the key RAM and in the PN RAM,
through the address-fault hook: formatter reads, protect starts and KL_READ_PN of the faulted
context are uncorrectable, the other context reads clean, and with the hook released both read
clean; every uncorrectable read's report on ``ecc_err_o`` is checked against the context, word
and code word that the specification gives); zeroize one and all under traffic; a warm reset while installed
keys are read and an install computes its powers (the test fails when the key RAM output holds no
key at the reset), reads during the new sweep, an install after it. Checked: every response and
frame-end answer (the start's IV and 64-bit PN included), the PN state of every PN operation's
response, every threshold event against the expected events of the contexts' versions (an
unexpected one fails at once, a missing one of a current version when the traffic has
drained), the response cycle of every operation (table above), the key purge pulse (one, in
the cycle before the response of every accepted operation, and one in the last cycle of each reset
sweep, which lasts N + 4 cycles with no request taken and no response), after each reset sweep that
the RAM output holds a zeroized word (zero data, the check bits of some context's address fold)
and the working registers and the free response registers are zero, that no operation
answers while a job or frame with the replaced version runs, and after each zeroize that the working
registers, the RAM output and the response and skid registers and the ECC write-back register hold
no erased key or H bits (zeroize all: all zero), and after each reset sweep that the free skid
register and the write-back register are zero.

Planted faults, each applied to a copy of the tree and run against ``dv/unit/ctx`` (a one-off run,
not part of ``make mutants``), all caught: purge read removed (by the assertion
``RamOutFreshPurge_A``, at the key purge of the first reset sweep), the reset sweep ending without
its purge read and key purge (by ``ResetPurgeFirst_A``; built without assertions, by the reset-sweep
check of the key-load agent), PN forwarding from W to C removed (a frame start's PN and the response
cycles), open-frame marks never set (an operation answered while a frame of the old version ran),
formatter response register not zeroed when taken (the zeroize check of the response register),
uncorrectable key words not flagged (a CTX_ERR start expected), wrong first operand of the H-power
products (a context read with wrong H powers), the key word's code-word flags left out of the start
decision (by the assertion ``CtxErrAlone_A``: a CTX_ERR start with a key), the + 1 dropped from the
replay check's carry-save stage (frame ends at PN = rx_next - window answered ``replay_ok`` = 0).
With the skid register and the ECC write-back, five more (same kind of run, all caught): the
write-back never written (section 8: three corrected reads where one is specified), the write-back
not dropped by a key-load write to its context (section 3: frame starts and reads returned a
replaced key, and an operation answered while a job ran with it), a corrected word kept in the cycle
of a key-load write to its context (section 8b: the read after a zeroize returned the old key), the
read-room check without the word at the RAM output (assertion ``RspRoom_A``), the skid register not
zeroed when its word moves on (the zeroize check of the skid register). With the address fold,
one more (same kind of run, ``dv/unit/ctx_bc``): the fold removed (``jice_ctx_ecc_fold``
returning zero) is caught by the address-fault section (the faulted reads return the other
context's key and PN state with no uncorrectable report) and by the zero-word checks after each
sweep.
