==========================================
Inline stream port (``rtl/inline``)
==========================================

The inline port protects and validates MACsec frames (IEEE 802.1AE) between a MAC and the
system: frames enter on an AXI4-Stream ingress, pass through the crypto core at strict priority
over the look-aside jobs, and leave on an AXI4-Stream egress with the ICV appended (protect) or
checked and stripped (validate). This section is the specification of the port; the unit
microarchitecture follows it. References: IEEE 802.1AE (MAC security), clauses on the SecTAG,
the PN, replay protection and the GCM-AES cipher suites; NIST SP 800-38D; "High-Throughput GCM
VLSI Architecture for IEEE 802.1ae Applications", section on the MACsec frame processing.

Frame format
============

Byte i of a frame is stream byte i (bus order: byte i of a beat at bits [8i+7:8i], ``tkeep``
bit i). Every beat but the last of a frame has all ``tkeep`` bits set; the last beat has
``tkeep`` contiguous from bit 0 (at least one byte). The port takes any other ``tkeep`` without
losing the framing (``tlast``): a beat before the last counts DataBytes bytes, the last beat
the bytes up to its highest set bit (at least one), a byte whose bit is clear is taken as zero,
and the frame ends with MALFORMED (section "Errors"). A frame at the ingress is::

  DA (6) | SA (6) | SecTAG: EtherType 88-E5 (2), TCI/AN (1), SL (1), PN (4), [SCI (8)] |
  user data | [ICV (16), validate only]

``AAD_LEN`` (sideband) is the length of DA, SA and SecTAG: 20 without the SCI, 28 with it; the
engine accepts 20 to 64. The PN field is bytes 16 to 19 (big-endian). Frames are 1 to 16,383
bytes at the ingress; 9,216-byte jumbo frames are in range. The software or MAC side builds the
SecTAG (TCI/AN with the E and C bits of the mode, SL, the SCI when the SC bit is set); the
engine reads only the fields named below (the SC bit of TCI/AN and the SL octet, section "Short
length and padding") and writes only the PN field (protect).

Short length and padding
------------------------

IEEE Std 802.1AE-2018, 9.7: the SL octet (byte 15) gives the number of octets of secure data
(the octets after the SecTAG, before the ICV) when there are fewer than 48, and is 0 otherwise;
its two top bits are reserved and zero. The SecTAG ends at byte 20, or at byte 28 when the SC bit
(bit 5 of TCI/AN, byte 14) says an SCI follows the PN; it does not depend on AAD_LEN, which may
count header bytes past the SecTAG. The port reads both octets from the beat that holds them
(beat 0 at 128 bits, beat 1 at 64) in every frame with crypto work (a frame with a start error is
not read) and applies, with T the SecTAG's end and N the ingress length:

==========================  ==================================  ==================================
SL octet                    Protect                             Validate
==========================  ==================================  ==================================
1..47                       N = T + SL, else MALFORMED          N >= T + SL + 16, else MALFORMED
                                                                (truncated); the ICV is bytes
                                                                T + SL .. T + SL + 15 and the
                                                                bytes after it are padding
0                           N >= T + 48, else MALFORMED         N >= T + 48 + 16, else MALFORMED
48..255 (reserved bits)     MALFORMED                           MALFORMED
==========================  ==================================  ==================================

An SL of 1..47 whose end lies inside the AAD_LEN header (T + SL below AAD_LEN) is MALFORMED as well.
The MALFORMED cases are end errors (section "Errors"). Padding is accepted: a validated frame with
SL 1..47 is processed as its first T + SL + 16 bytes, also when its SL end lies inside the AAD_LEN
header (MALFORMED), whatever follows (any length up to the 16,383-byte limit), and leaves with T +
SL bytes; the padding is never hashed, never compared and never sent (it leaves no egress byte), its
beats return their buffer credits as they arrive, and a ``tkeep`` violation or RX_ERR on them still
counts for the frame. A frame shorter than 17 bytes has no SL check (it is MALFORMED by its length).
The engine does not write SL on protect: it enforces it, so a protected frame never leaves with an
ICV over an SL that does not match it (known issues).

Sideband word (``jice_sb_t``, ``s_axis_tuser_i`` on the first beat of a frame; on the last beat
only bit 0 counts, RX_ERR, below; the other beats' ``tuser`` is ignored), 70 bits, fields from
the top bit down:

===========  =======  ==========================================================================
Field        Bits     Meaning
===========  =======  ==========================================================================
CTX          69:62    context number
DIR          61       0 protect, 1 validate
MODE         60:59    0 INL_INTEGRITY, 1 INL_CONF, 2 INL_CONF_OFS (3 is MALFORMED)
CONF_OFFSET  58:52    bytes of user data in clear (INL_CONF_OFS only)
AAD_LEN      51:44    header bytes (DA, SA, SecTAG)
PN           43:12    validate: the frame's PN; protect: ignored
reserved     11:1     zero; bit 0 is ignored on a first beat (RX_ERR on a frame of one beat)
===========  =======  ==========================================================================

GCM mapping
===========

The IV is 96 bits, J0 = IV || 0x00000001, and depends on the context's cipher suite (set at
install, IEEE 802.1AE-2018):

* GCM-AES-128/192/256 (32-bit PN): IV = SCI || PN (64 + 32 bits, the context's SCI,
  big-endian).
* GCM-AES-XPN-128/192/256 (64-bit extended PN): IV = (SSCI || PN) XOR salt, with the context's
  32-bit SSCI, the 64-bit PN and the 96-bit salt, big-endian. The SecTAG carries the PN's low 32
  bits.

The PN is the context's transmit PN when protecting (the sideband PN is ignored) and, when
validating, the sideband PN (the MAC side parses it from the SecTAG; a sideband PN that differs
from the SecTAG's makes the ICV check fail, because the SecTAG is part of the AAD), for XPN with
its upper 32 bits recovered by the context store (section "Receive replay state"). The context
store forms the IV and returns it with the frame's 64-bit PN in the frame-start response; the
port builds J0 from it and carries the 64-bit PN to the frame end. The modes
(``jice_inl_mode_e``):

==============  =====================================  ======================================
MODE            AAD (authenticated, in clear)          Text (encrypted or decrypted)
==============  =====================================  ======================================
INL_INTEGRITY   the whole frame but the ICV            none: the ICV is the GMAC tag
INL_CONF        the first AAD_LEN bytes                the user data
INL_CONF_OFS    the first AAD_LEN + CONF_OFFSET bytes  the user data after CONF_OFFSET bytes
==============  =====================================  ======================================

CONF_OFFSET is 0 to 127 bytes (802.1AE uses 0, 30 and 50) and must be 0 in the other modes.
The ICV is the full 16-byte GCM tag: ICV = GHASH(AAD, text) XOR E(K, J0), computed over the
ciphertext. A user-data region shorter than CONF_OFFSET leaves no text (the frame is then
authenticated only).

Transmit PN
===========

The engine owns the transmit PN: protect takes the context's next PN, writes its low 32 bits
into bytes 16 to 19 of the frame (so the AAD and the egress frame carry it) and stores PN + 1.
Software cannot reuse a PN by mistake, and two frames of one context never share a PN. An
install sets the next PN to the initial PN that the key-load install gives (``NEXT_PN``, 64
bits; 0 counts as 1, as the key agreement entity of IEEE 802.1X may start a security association
at any PN; with 32-bit PNs it must be below 2^32). The next PN of a context is read and written
back in one interlocked read-modify-write (``ctx.rst``, "Inline frame start and frame end"), so
frames of one context back to back take consecutive PNs; a frame with a start error consumes no
PN. The key-load operation KL_SET_TX_PN raises the next PN (never lowers it) and KL_READ_PN reads
it back (programming model, "Key-load port"). A set and the frames of its own context are
ordered in the same read-modify-write pipeline, at the cycle the set takes its slot: a frame
started before it takes the old next PN and the set then leaves max(that PN + 1, value); a frame
started after it takes max(next PN, value) (``ctx.rst``, "Key-load operations").

* Threshold: a protect whose PN is at or above the threshold of its suite (``INL_PN_THRESH``,
  32 bits, reset 0xC000_0000, for 32-bit PNs; ``INL_XPN_THRESH_HI`` and ``_LO``, 64 bits, reset
  0xC000_0000_0000_0000, for XPN), an install whose initial PN is, or a KL_SET_TX_PN that moves
  the next PN there, raises the context's threshold event once per key. Events of several
  contexts queue in the context store (a pending bit per context) and are reported one at a
  time: ``IRQ_STATUS.INL_PN`` with the context in ``INL_PN_CTX``; clearing ``INL_PN`` lets the
  next pending context in (``ctx.rst``, "PN threshold events").
* Exhaustion: the last PN is 2^32 - 1 (GCM-AES) or 2^64 - 1 (XPN); after it the next PN is 2^32
  or 2^64 (65-bit state): the context protects no further frame; such a frame leaves with
  PN_EXHAUST (start error, below) and the PN state is not changed. A new install restarts at its
  initial PN. An XPN context's PN crosses 2^32 like any other value: the SecTAG's 32 bits wrap to
  0, the IV carries the whole PN, and no PN is used twice.

Receive replay state
====================

Per context: the lowest acceptable PN (``rx_lowest``, 65 bits) and the replay window
(``replay_window``, 32 bits, set at install through the key-load port; 0 = strict order; at most
2^30 for XPN, the standard's maximum). An install with initial PN P sets the lowest acceptable
PN to max(1, P - window): the state of a security association whose last valid frame was
P - 1 (IEEE 802.1AE, replay protection: lowest acceptable PN = highest valid PN + 1 - window).
KL_SET_RX_PN raises it (never lowers it), KL_READ_PN reads it back; a frame end before the set's
slot in the PN pipeline is checked against the old lowest PN, one after it against the raised
one. A validated frame:

* has the 64-bit PN: the SecTAG's PN for GCM-AES; for XPN the SecTAG's 32 bits p with the upper
  32 bits recovered from the lowest acceptable PN L at the frame start (IEEE 802.1AE-2018):
  L[63:32] when p >= L[31:0], else L[63:32] + 1 (the epoch above L), so the recovered PN is at
  or above L; the IV uses that PN. An XPN frame with no epoch above L (p below L[31:0], L at or
  above 2^64 - 2^32): its upper 32 bits wrap to 0, the IV uses that PN, and it leaves with
  REPLAY_FAIL;
* passes the replay check when its PN >= the lowest acceptable PN at its frame end (PN 0 never
  passes; an XPN frame whose epoch above L does not exist, L at or above 2^64 - 2^32, never
  passes);
* updates the lowest acceptable PN to max(L, PN + 1 - window) only when its ICV matches, its
  replay check passes and it has no other error: a forged or replayed frame never moves the
  state. A forged XPN frame whose 32 bits fall just below L[31:0] is recovered into the epoch
  above L and fails its ICV check (its IV is not the sender's).

The check and the update are one read-modify-write at the end of the frame, after the ICV
compare, in frame order, so frames of one context back to back see each other's updates. The
result sets REPLAY_FAIL on the frame's last beat.

Rekey with frames in flight. A frame is checked against the state of the security association
it was received on (IEEE 802.1AE): a validated frame whose start read the context before an
install or zeroize one of that context wrote it (so it was decrypted and its ICV checked with
the old key) and whose frame end comes after the write is checked against the old key's receive
state, and only that state is updated by it. The context store keeps that state (the lowest
acceptable PN, taken from the PN word the write replaces) from the write until the last such
frame has ended, and the key-load response waits for those frame ends; the new key's state
starts at the install's values and is moved only by frames that started after the write. A frame
in flight across a zeroize all fails its replay check (REPLAY_FAIL) and updates nothing: the
store keeps no state of the erased contexts. A frame start that reads a PN word with an
uncorrectable ECC error gives CTX_ERR (both directions); a frame end that does fails
(REPLAY_FAIL) and writes nothing (``ctx.rst``, section "ECC").

Errors
======

Start errors are known from the sideband and the context before any data is processed:

* MALFORMED: MODE = 3, CONF_OFFSET nonzero outside INL_CONF_OFS, AAD_LEN below 20 or above 64,
  CTX not below NumContexts, reserved bits set.
* NO_KEY: the context holds no key. POLICY_FAIL: the context's usage policy forbids inline frames
  (``allow_inline`` clear, or ``deny_gcm`` set: a CMAC-only context) or this direction. PN_EXHAUST
  (protect: the context's transmit PN is past the suite's last PN). CTX_ERR: uncorrectable error in
  the context's key word or PN word (the store's ``ctx_err`` flag or the record's ``ecc_error``; the
  port takes either as the error, so a record read with an error never gives its key, H powers or
  SCI to an item).

End errors are known at the last beat: MALFORMED when the frame is shorter than AAD_LEN (protect)
or AAD_LEN + 16 (validate), or longer than 16,383 bytes, or when a beat of it broke the
``tkeep`` contract (section "Frame format"), or when its SL octet does not fit it (section
"Short length and padding"); RX_ERR when bit 0 (``InlRxErrBit``) of the last
beat's ``tuser`` is set, the MAC's upstream error for the frame (an FCS or PHY error, a
truncated frame); ICV_FAIL; REPLAY_FAIL. MALFORMED and RX_ERR are end errors of the same kind: a
protected frame leaves without an ICV (its PN is consumed), a validated frame has no ICV check,
no replay check and no replay update (its frame end sends ``ok`` = 0), so a frame marked bad
upstream never leaves as good and never moves the receive state. RX_ERR is reported on every
frame whose last beat carries it, a frame with a start error included. A frame with a start
error gets no end error other than RX_ERR (no MALFORMED for its length, ``tkeep`` or SL).

Precedence of the start errors: MALFORMED alone (the frame sends no context request); else
CTX_ERR alone; else NO_KEY alone; else POLICY_FAIL and, when protecting, PN_EXHAUST, each as it
applies. The context store checks the policy and the PN itself and writes PN + 1 only for a
frame without a start error, so a refused frame consumes no PN. End errors: a length error gives
MALFORMED; a frame with MALFORMED has no ICV check (no ICV_FAIL) and neither a replay check nor a
replay update.

A frame with a start error does no crypto work, consumes no PN and leaves with the ingress length
and every data byte zero (no plaintext and no unprotected data leave), its flags on the last beat.
A frame with an end error leaves with its length as processed (protect: without an ICV; validate:
stripped when at least 16 bytes long) and its flags; a validated frame of exactly 16 bytes has
nothing left and leaves as one null beat (``tkeep`` all zero, ``tlast``, its flags), the only
beat with no byte; a validated frame with ICV_FAIL or REPLAY_FAIL has already sent its decrypted
bytes, flagged on the last beat, as a MAC receive path expects: the receiver drops flagged
frames. The next frame is never affected.

A frame refused by the policy (POLICY_FAIL) or by a context error (CTX_ERR) is forwarded: it
leaves in its place in the frame order, with the ingress length, every byte zero and its flag,
so the MAC drops it; the port never drops a frame itself. It sends no item to the crypto core,
no frame end to the store and no replay update, and the frames before and after it (of its
context or of others) pass as if it were not there.

Egress
======

* Protect: the frame with the ciphertext in place of the text and the 16-byte ICV appended after
  the last byte (in the free bytes of the last beat and the beats that follow).
* Validate: the frame with the plaintext in place of the text, the last 16 bytes (the received
  ICV) stripped.
* Validate with padding (SL 1..47): the frame up to SecTAG + SL, the ICV and the padding after
  it stripped.
* ``m_axis_tuser_o`` is the status word ``jice_es_t`` (17 bits) on the last beat, zero on the
  other beats. Bits 7:0 are the flags, all zero when the frame is good: 0 ICV_FAIL,
  1 REPLAY_FAIL, 2 NO_KEY, 3 PN_EXHAUST, 4 MALFORMED, 5 POLICY_FAIL, 6 CTX_ERR, 7 RX_ERR.
  Bit 8 is the frame's direction (DIR: 0 protect, 1 validate) and bits 16:9 its context (CTX),
  both as the frame's sideband word gave them, on every frame (a frame with a start error, a
  sideband MALFORMED included, and a protected frame whose last beat is an ICV beat), so an
  integrator pairs each status with its frame's direction and context without keeping the
  ingress order. Frames still leave in ingress order.
* Continuity: once a frame's first beat has left, every later beat of the frame leaves in the
  next cycle in which ``m_axis_tready_i`` is high, for every frame that the ingress offered
  without a pause of its own (``s_axis_tvalid_i`` high from its first beat to its last, the
  contract of a MAC receive path), also when the port itself held ``s_axis_tready_o`` low
  inside the frame (egress backpressure filling the buffers, a stream of short frames). With
  the iterative AES this holds for frames of up to ``InlFrameBytes`` bytes (the configuration
  field, 2,000 by default: the envelope frame of IEEE Std 802.3); a longer frame is forwarded
  once it fills the egress buffer and may pause. The guarantee is built into the release of a
  frame's first beat, never left to the traffic:

  - Fixed-latency (unrolled) AES: a frame is released when it has made Delay cycles of progress
    since its J0 item entered the crypto core (EgressDelay, section "Microarchitecture"), or
    earlier when its result is in (the whole frame is then in the buffer). A cycle of progress
    is every cycle after J0 except a cycle of the frame's item phase (its J0 to its last item)
    in which the core took no item of the frame: an ingress pause, a stall of the port's own
    ingress, an H-power or item stall of the core before the release each make the frame's tail
    later by one cycle, and its release too. Once the frame has started to leave, the core takes
    its items in the cycle they are offered (asserted, ``StartedItemTaken_A``: the frame is the
    oldest in the egress, so no older result holds the core's inline credits), and egress
    backpressure stops its egress as long as its ingress, while the egress buffer holds the
    frame's beats ahead. The release never depends on buffer room or credits: a held frame has
    fewer beats than the buffer (``HeldFits_A``).
  - Iterative AES, whose rate depends on the traffic: store and forward. A frame is released
    when its result is in, so the whole frame with its ICV or status is in the port; the egress
    buffer holds ``InlFrameBytes`` and one beat more. Only a frame longer than that, which can
    never be whole in the buffer, is released when its beats fill it (no credit left while the
    head frame is incomplete means exactly that).
  - Validated frames also need the context store's frame-end answer within ``EndRspLatency``
    cycles (6) of the request, which the store gives beside key-load operations of every kind
    and frame starts (its bound, ``ctx.rst``, "Inline frame start and frame end"; asserted on
    both sides, section "Latency and priority").

  A frame with a start error is not held (its beats are zero and it has no result). The hold is
  counted from the J0 item, not from a ready egress beat: a frame's first beats are header bytes
  (AAD_LEN >= 20 bytes) that are ready long before its text, and an integrity-only frame has no
  text at all, while every frame's last beat waits for the ICV or the replay answer, which
  follow the frame's LEN item at a fixed distance from J0.
* Backpressure: egress backpressure fills the egress buffers and stops the ingress through
  credits (``s_axis_tready_o`` low); it never stops the look-aside path.

Latency and priority
====================

Zonal-gateway targets (requirements), AES-256: at most 72 cycles from the first ingress beat to
the first egress beat of a protected frame, and the ICV at most 16 cycles after the last payload
beat (in this design the ICV follows the last payload beat on the next cycle or shares its beat).
Both hold under saturating look-aside traffic: an inline item enters the crypto core ahead of a
look-aside item in the cycle it is ready (strict priority at block granularity), and every inline
output (text blocks, frame results) has its own FIFO and credits in the core, so the write DMA
never stops the inline egress, nor the reverse.

Budget (AES-256, LA = 56, q = 4, L = 4), counted from the cycle the first beat is accepted on
the port (0): intake FIFO output 1, context read 2 (request, RAM output register), the window
takes the first beat with the response at 3 (key, IV || 1 and H powers into registers), the
first block into the item register at 4, the J0 slot (J0 riding the first AAD block) into the
core at 5: E(K,J0) starts at 5. The intake takes a protected first beat only when its frame
keeps this budget and its first egress beat finds the egress free (section "Microarchitecture",
Ingress: the window and egress horizons), so every protected frame whose first beat the port
takes leaves its first egress beat 72 cycles later, in any stream of frames of any legal length
and either direction, as long as the crypto core takes each inline slot when it is offered and
the egress is ready (the exceptions are listed in "Known issues": a J0 slot held one cycle
behind a key install's lent AES slot, or for the look-aside share); where the window or the
egress is not free yet, where the context store announces that it takes no frame start in the
next cycle (a key-load operation's PN slot, a PN write of its pipeline), or while the crypto core
asks for a free cycle for a lent GHASH slot (an install's H-power products, a look-aside IV
hash), the port holds ``tready`` low before the first beat, which does not count in the frame's
latency. Key-load operations of other contexts (PN read and set, zeroize one, install) and lent
GHASH slots therefore cost a protected frame no cycle after its first beat
(``top_inline_latency_kl``). A validated frame's first beat, which the ICV strip holds one cycle
more (J0 at 6), is taken while the blocks still due for earlier frames (the assembler's window
bound plus one per beat in the intake FIFO, or the exact count of the window's frame when the
intake holds just its rest) are at most 4 ("Crypto core", section "Inline slots"); with that
limit the validate streams run at 6.000 cycles per 64-byte frame and 96.000 per 1,514-byte frame
(``make perf``, targets 6 and 96).
Tail: the last text block leaves the AES at t, the length block at t + 1, the GHASH
look-ahead drains the frame's last q blocks by t + 5, the last product is out at t + 9, the hash
and E(K,J0) combine in the tag unit's output register (the frame result LA + q + L = 64 cycles
after the LEN item, ``core.rst``), in the egress one cycle later.

The slots are the AAD blocks first (two for AAD_LEN = 20: bytes 0..15 and 16..19, J0 on the
first), then the text blocks, one per cycle. Counted from the J0 slot, the LEN item of a
protected frame of N bytes enters ceil(A/16) + ceil(T/16) cycles later (A AAD bytes, T text
bytes), while the egress beat that receives the first ICV byte is beat floor(N/16), which the
first beat precedes by floor(N/16) cycles; ceil(A/16) + ceil(T/16) - floor(N/16) reaches 2
(AAD_LEN = 20 and a text of 17 bytes, for example). The first beat must therefore leave
2 + 64 + 1 = 67 cycles after the J0 slot (EgressDelay, section "Microarchitecture"), at
5 + 67 = 72 cycles: the target, with no cycle to spare. The ICV leaves in the beat of the last
payload byte or the next one. ``make perf``
(``top_perf``) measures both targets in ``jice_top``, idle and under AES-256 look-aside
saturation: 72 and 72 cycles to the first egress beat (``inline_first_beat_latency``,
``inline_first_beat_latency_under_lookaside``; ``top_perf`` run on this RTL), 80 for a
validated frame
(``inline_validate_first_beat_latency``, INFO), the ICV 1 cycle after the last payload beat. The
unit test (``dv/unit/inline``) runs with a
crypto-core stand-in of the same latencies.

Body-controller (64-bit, iterative AES): the same function; a frame leaves once it is whole and
its result is in (or once it fills the egress buffer), so its latency grows with its length
(140 to 908 cycles over the unit test's isolated frames of 64 to 1,500 bytes with a core
stand-in of 4 blocks per 64 cycles; no target).

Units
=====

=================  ============================================================================
Module             Function
=================  ============================================================================
jice_inl           The port: instances below, the context-response handshake shared by the
                   ingress and the assembler, ``inl_busy_o``.
jice_inl_ingress   Head stage: start errors, PN insertion, zeroing, ICV strip, SL check and
                   padding drop, frame byte count and end errors; data beats to the assembler
                   and the egress, frame records, PN threshold event; holds
                   ``jice_inl_intake``.
jice_inl_intake    Intake FIFO, credits of the egress buffer and of frames, sideband checks,
                   context request FIFO.
jice_inl_asm       Block assembler: AAD and text bytes into 128-bit blocks (block order, zero
                   padded), J0, counter blocks (inc32), the length block, the TAG item, the
                   items and H powers for the crypto core.
jice_inl_result    Frame results of the core paired with the frames' tail records, replay
                   read-modify-write requests, result and replay answer FIFOs (bypassed).
jice_inl_egress    Egress buffer (frame beats) and text buffer (the core's text blocks), each a
                   ``jice_ram_2p`` behind ``jice_ram_fifo``; merge of the text into the frame
                   bytes, ICV append, status, frame release, output FIFO, ``tuser``, counters.
jice_inl_hold      Release of a frame's first beat after EgressDelay cycles of progress from
                   its J0 item (the frame in its item phase as a counter, then one delay line
                   per direction).
jice_inl_pkg       Limits of the frame format, the context-store records, the records between
                   the modules, the latency and size functions of a configuration.
=================  ============================================================================

``jice_inl_types.svh`` declares the records whose width follows the configuration: the data beat
``jice_inl_beat_t`` (``DataWidth`` data bits, byte count, last, MALFORMED, RX_ERR) and the
intake FIFO entry ``jice_inl_intake_t`` (the beat as taken from the port, first-beat flag,
``tkeep`` violation, ``tuser`` word and the sideband's MALFORMED check).

Interfaces
==========

Inline port to context store (``jice_ctx``; the inline port has priority on the context RAM):

* Frame start (valid/ready request ``{ctx, dir, pn}``, valid/ready response): the key, key size
  and H powers (``jice_ctx_t``), the frame's IV and its 64-bit PN (protect: the PN to use, the
  store has already written PN + 1 back; validate: the SecTAG's PN, recovered to 64 bits for
  XPN), or the start error flags with a zero IV and PN (the store writes nothing). The response carries the
  start-error flags CTX_ERR, NO_KEY, POLICY_FAIL and PN_EXHAUST, decided by the store (it holds
  the policy); the port applies their precedence (above). One request per frame, responses in
  request order. The replay window is not part of the response: the replay check is the store's
  frame-end read-modify-write, and the port never needs the window.
* Start hold (``ctx_start_hold_i``, from the store's registers and the port's frame end request
  register, ``ctx.rst``, "Inline frame start and frame end"): high in a cycle after which the
  store takes no frame start for a reason of its own (a key-load operation's PN slot, a W write
  of its PN pipeline, a frame end refused once, which goes before a frame start). The store
  refuses a start request only in a cycle the hold announced, one cycle after it took a start,
  while its start response has not been taken, or with a full frame FIFO; the port takes no
  protected first beat (timed admission) while the hold is high.
* Frames in flight (the drain of an install or zeroize, ``ctx.rst``, section "Drain after the
  write"): the port has no drain port of its own. Every frame whose start response has no start
  error (a frame with crypto work, the only ones that receive a key) gives exactly one frame
  result of the crypto core on ``inl_res``, in frame order; the store counts these frames per
  context from its own start responses and retires each at the core's result handshake
  (``inl_res_done_i`` of ``jice_ctx``, which ``jice_top`` connects to ``inl_res_valid_i`` and
  ``inl_res_ready_o`` of the port). A key-load write of context C therefore waits only for the
  frames of C that took the old key; the other contexts' frames keep flowing. A frame's items all
  carry the key of its own start response (taken with its J0 item into ``key_q``), so a frame
  that started before the write finishes with the old key and one that started after it uses the
  new key: no frame mixes keys.
* Frame end (validate; valid/ready request ``{ctx, pn, ok}``, valid/ready response
  ``{replay_ok}``): the replay read-modify-write; ``ok`` = ICV matched and no other error, the
  only case that updates the state. Responses in request order. Every validated frame that
  passed its frame start (no start error) sends exactly one frame end, in frame order, so that
  the store can pair them; a frame with MALFORMED sends ``ok`` = 0 and the port ignores its
  answer (no replay check is reported).
* The PN state (transmit next PN, receive next PN) sits in a RAM of its own beside the key RAM,
  so the per-frame updates never rewrite a key word; a read-modify-write of a context waits while
  a write of the same context is pending (interlock), so frames back to back are exact.

Records of ``jice_inl_pkg`` (packed, first field at the top) and the ports of ``jice_inl``:

========================  =====================================  ===============================
Record                    Fields                                 Ports of ``jice_inl``
========================  =====================================  ===============================
``jice_inl_start_req_t``  ctx [7:0], dir, pn [31:0]              ``ctx_start_req_valid_o``,
                                                                 ``_ready_i``, ``ctx_start_req_o``
``jice_inl_start_rsp_t``  iv [95:0], pn [63:0], ctx_err,         ``ctx_start_rsp_valid_i``,
                          no_key, policy_fail, pn_exhaust        ``_ready_o``, ``ctx_start_rsp_i``
``jice_ctx_t``            installed, key_size, key, hpow         ``ctx_start_rsp_ctx_i`` (same
                          (the formatter's context record)       handshake as the response)
``jice_inl_end_req_t``    ctx [7:0], pn [63:0], ok               ``ctx_end_req_valid_o``,
                                                                 ``_ready_i``, ``ctx_end_req_o``
``jice_inl_end_rsp_t``    replay_ok                              ``ctx_end_rsp_valid_i``,
                                                                 ``_ready_o``, ``ctx_end_rsp_i``
========================  =====================================  ===============================

The response is taken (``ctx_start_rsp_ready_o``, a register) one cycle after the port used it;
it must stay valid and stable until then. ``ctx`` is the sideband's 8-bit field, checked below
NumContexts before any request.

Inline port to crypto core (``jice_gcm_core``), beside the formatter's ports:

* ``inl_item`` (``jice_item_t`` with ``jice_aes_op_t``, ``inl_item_j0`` and ``inl_icv``,
  valid/ready): one slot per cycle, the AAD, TEXT and LEN items of one frame in that order
  (``job`` unused, ``tag_len`` 16, ``job_last`` on LEN); J0 rides the frame's first hash item
  (``inl_item_j0`` set, ``aes_op`` J0's operand) and a validated frame's received ICV its LEN
  item (``inl_icv``, block order; zero on every other slot), so a frame costs the core its GHASH
  blocks ("Crypto core", section "Inline slots"); a frame with a start error sends nothing.
  ``hash_first`` and ``hash_last`` mark the hash; the sender gives
  no power: GHASH selects the tail powers itself (``pow`` = 0). Every item has ``dir`` = 1 for a
  validated frame and ``status`` ST_OK. Only the slots the core enciphers, the J0 slot and TEXT,
  carry the AES operand ``aes_op`` (the frame's key, key size and counter); other slots carry a
  zero operand, which the core's AES never loads (its data and key banks take only active slots,
  "AES pipeline"), so a zero key between the blocks of frames or jobs of other key sizes changes
  no key schedule. J0's counter is SCI || PN || 1, each TEXT counter inc32 of the previous one. AAD
  and TEXT items carry their byte count in
  ``nbytes`` (16 but on the last AAD and the last text block), the bytes past it zero; LEN carries
  [len(A)]_64 || [len(C)]_64 in bits. ``hash_first`` (and with it J0) is on the first AAD block,
  or on LEN for a validated frame of exactly 16 bytes (no data byte).
* ``inl_hpow`` (``jice_hpow_t``, valid/ready): the H powers of the frame, offered from the cycle
  after its first beat entered the assembler; the frame's first slot is offered only after the
  core has taken them.
* ``inl_oblk`` (``jice_oblk_t``, valid/ready): the text output blocks of the frames in order.
* ``inl_res`` (``jice_jres_t``, valid/ready): one result per frame in order: protect, the ICV in
  ``tag`` (16 bytes, bus order); validate, ST_OK or ST_AUTH_FAIL from the constant-time compare.
* ``inl_gap_req_i`` (from the core's registers, where the port times its protected first beats:
  the unrolled AES with 128-bit beats): a lent GHASH slot waits, or an install's products are
  due; the port leaves one AES input cycle without a slot before each protected frame's first
  slot while it is high (above, "Microarchitecture"), and the core holds no protected J0 slot for
  the lent slot.
* ``inl_busy_o`` (register): a frame is in the port. The core keeps its clock gate open while it
  is high, so that a frame's J0 item does not wait for the gate to open (one cycle after an idle
  period).
* Latencies the egress hold assumes (fixed-latency AES): an output block LA + 1 cycles after its
  TEXT item was taken, a frame result LA + q + L cycles after its LEN item, where LA is
  ``jice_aes_latency`` of ``jice_aes_pkg``; the frame end response at most ``EndRspLatency``
  cycles (a parameter of ``jice_inl``, by default ``InlEndRspLatency`` = 6 of ``jice_inl_pkg``)
  after the port offered the request: the store takes a frame end at most ``InlEndWaitMax`` = 4
  cycles after it is offered (a frame start taken in that cycle, a key-load operation's R slot,
  the W writes of both; a frame end refused once goes before a frame start) and answers 2
  cycles after it takes it (``ctx.rst``, "Inline frame start and frame end"). Both sides assert
  it: ``EndWaitBound_A`` and ``EndOfferSpacing_A`` in ``jice_ctx_pn``, ``EndRspInTime_A`` and
  ``EndRspTwoAfter_A`` in ``jice_inl_result``.
  The port always takes ``inl_oblk`` (its text buffer has room by construction); it takes
  ``inl_res`` while its four-entry result FIFO has room, which only fails under egress
  backpressure (the core then holds the inline results and stops inline items, never the
  look-aside path).

Registers
=========

``INL_PN_THRESH`` (threshold of 32-bit PNs), ``INL_XPN_THRESH_LO`` and ``INL_XPN_THRESH_HI``
(threshold of XPN contexts, 64 bits), ``INL_PN_CTX`` (context of the threshold event being
reported), interrupt status and enable bit ``INL_PN``; counters of frames protected, validated,
ICV failures, replay failures and malformed frames (read-only, wrapping). See ``registers.rst``.
The PN state of a context is read and set through the key-load port (programming model,
"Key-load port"), not through registers.

The threshold events are the context store's (``ctx.rst``, "PN threshold events"): the register
file gives the store the two thresholds and takes one pending context at a time from it. The
counters leave the port as 32-bit values, ``cnt_protected_o`` and ``cnt_validated_o`` (frames that
left without a flag), ``cnt_icv_fail_o`` and ``cnt_replay_fail_o`` (frames that left with that
flag), ``cnt_err_o`` (frames that left with MALFORMED, NO_KEY, PN_EXHAUST, POLICY_FAIL, CTX_ERR or
RX_ERR, one count per frame: the register INL_ERR), each updated one cycle after the frame's last
beat left, all in the egress (``jice_inl_egress``), which owns the frame's last beat and its status.

Microarchitecture
=================

::

                +------------------------- jice_inl_ingress ---------------------------+
   s_axis ----->| credits -> intake FIFO (8) -> head stage: start decision, PN, zero,   |
   tuser ------>| sideband check -> request FIFO (2) --> ctx start req                 |
                |                      ctx start rsp (read) --^  ICV strip, byte count |
                +---------|-------------------------|-----------------|--------|------+
                          | data beats (crypto)     | data beats      | frame  | tail
                          v                         v                 v info   v records
   ctx start rsp --> jice_inl_asm            jice_inl_egress                 jice_inl_result
   (taken at J0)     window, blocks,         beat buffer (RAM) ----+         pairing, replay
                     J0 / AAD / TEXT /       text buffer (RAM) ----+ merge   request, result
                     LEN / TAG -> spill      frame FIFO, hold -----+  |      and answer FIFOs
                         |  hpow                  ^ inl_oblk          v         |  ^   ^
                         v                        |            output FIFO     |  |   |
                     crypto core --------------------------------------------->+  |   inl_res
                                                                   m_axis   ctx end req / rsp

Ingress (``jice_inl_ingress`` with ``jice_inl_intake``)
  The intake (credits, sideband check, request FIFO, intake FIFO) is the module
  ``jice_inl_intake``; the head stage is the rest of ``jice_inl_ingress``. The two are joined by
  the intake FIFO's output handshake and the credit return of the ICV strip, without a register
  between them. A beat is taken (``s_axis_tready_o``, from registers, and on a first beat the
  offered DIR bit, which selects the admission limit) when the intake FIFO has room, a credit of
  the egress buffer is left and, on a first beat, a frame credit and room
  in the request FIFO. So
  every beat behind the intake has its egress entry and every frame its records. The sideband check
  (MALFORMED) is made on the port; a frame that passes sends ``{ctx, dir}`` through the two-entry
  request FIFO (a register toward the store). The head stage takes one beat per cycle from the
  intake FIFO. On a first beat it waits for the frame's response at the store's output and decides
  the frame: MALFORMED from the sideband needs no response; otherwise the response's flags with
  their precedence. It only reads the response: the assembler uses it with the J0 item, or this
  stage for a frame with a start error, and ``jice_inl`` takes it from the store one cycle later
  from a register (no path runs from the store's response back to its ready); ``owed_q`` marks a
  response read and not yet taken, so the next frame waits for its own. Then per beat: the PN into
  bytes 16..19 (protect; beat 1 at 128 bits, beat 2 at 64), every byte zero for a start error, the
  byte count (15 bits, saturating past 16,383), and at the last beat the end error MALFORMED. A
  validated frame passes a delay of IcvBeats = 16 / DataBytes beats: a held beat leaves when the
  next arrives; at the last beat the oldest held beat becomes the last data beat with the last
  beat's byte count, and the received ICV is the 16 bytes that follow it (a shift of the held beats
  and the last beat by the registered byte count); the dropped beats return their credits. A
  validated frame of exactly 16 bytes leaves one null beat, a shorter one unstripped (at 64 bits a
  two-beat frame takes one extra drain cycle). The SL octet and the SC bit are read from their
  beat into registers (the SL's length, a down-counter of the bytes to the ICV's end); with SL
  1..47 a validated frame's beat that holds the ICV's last byte is the strip's last beat: when
  padding follows, that beat waits in a register (``pad_data_q``, with its count) while the
  padding beats are dropped, and the frame's last beat then closes the strip from it with the
  flags (MALFORMED, RX_ERR) of the whole frame. Frames with a start error are not delayed. The intake
  FIFO of 8 beats absorbs the context read of a frame (3 beats) and the slots of a frame that take
  no beat (LEN, the block split at the text start), so a frame alone in the port is taken at one
  beat per cycle.

  First-beat admission of a protected frame (unrolled AES, 128-bit beats). The intake keeps four
  horizons in registers, each a count of cycles from the current one that falls by one per
  cycle, computed from the beats it takes (the offered beat's ``tkeep`` count and ``tlast``, the
  sideband's DIR, MODE, AAD_LEN and CONF_OFFSET): ``emit_hz_q``, the cycle in which the last data
  block of the beats taken leaves the window; ``free_hz_q``, the cycle in which the window can
  take the next frame's first beat; ``entry_hz_q``, the window entry of the open frame;
  ``egress_hz_q``, the cycle after the last egress beat of the frames taken. Per beat: a first
  beat enters the window at max(``free_hz_q``, 3), 4 for a validated frame (the ICV strip holds
  its first beat until the next); each beat gives one data block and the last beat one more
  exactly when the AAD region (AAD_LEN + CONF_OFFSET, R) ends inside a block, text follows and
  the last data beat holds more than R mod 16 bytes (so a frame gives ceil(R/16) +
  ceil((N-R)/16) blocks, N its data bytes), each block one cycle after the previous one and at
  least two cycles after its beat was taken; a validated frame's first beat gives none (its data
  is one beat behind, the last data beat with the last beat's count). At the last beat the
  window is free for the next frame after the frame's LEN, and no earlier than 4 cycles after the
  frame's entry: the context store takes the next frame start only once its response register
  is free (two cycles after the window used the response) and answers two cycles later, and a
  frame whose LEN carries its J0 holds the window as long. The frame's J0 follows its entry by 2
  cycles and its first egress beat the J0 by the hold's delay (67 protect, 74 validate); its
  egress beats are one per ingress beat, and the ICV beat when protecting. A protected first beat
  is taken only when ``free_hz_q`` is at most 3 (its J0 at 5), ``egress_hz_q`` at most 72 (its
  first egress beat at 72 finds the egress free) and the context store's start hold
  (``ctx_start_hold_i``, a decode of the store's registers) is low: in a cycle after which the
  store takes no frame start (a key-load operation's R slot, a W write of its PN pipeline: a
  protect start, a frame end, an ECC write-back or a key-load operation's word) the first beat
  waits at the port, so the start request that it sends in the next cycle is always taken at
  once (``StartOnTime_A``). While the crypto core asks for a gap (``inl_gap_req_i``, a lent
  GHASH slot needs a cycle without an inline block at GHASH), a protected first beat is taken
  only after a cycle at the first-beat position in which the window horizon allowed one and
  none was taken (``gap_left_q``): the frame enters the window a cycle after it is free, and one
  AES input cycle without an inline slot precedes its J0 slot, which the core then never holds
  for the lent slot ("Crypto core", section "Lent slots under inline traffic"). A cycle in which
  the core leaves an offered slot or H-power set waiting (``core_wait``, a few gates from the
  core's registers and the item register's) freezes the horizons in that cycle, as it moves
  every later slot, J0 and release by one cycle: a first beat offered in it is judged with the
  delay. A start request that the store refuses freezes them in the next cycle (registered;
  then, as in the refusal's cycle, no protected first beat can be due, asserted by
  ``NoAdmitInStartWait_A``), and a cycle without a beat inside a frame freezes the egress
  horizon (an ingress pause delays that frame's release). Frames without a start error and, when validated, without padding after the
  ICV are counted exactly; a start error, a MALFORMED end or padding gives fewer blocks or beats
  than counted, which can only hold a later protected first beat longer. The horizons saturate
  at 1,023, far above the beats the port can hold (asserted never reached). ``AdmitOnTime_A``
  checks that a protected first beat so taken reaches the head stage at most 3 cycles later
  (earlier with a sideband MALFORMED). The horizons count every wait of the store and of the
  core, so the check excuses only the first beats already taken when the core leaves a slot
  waiting (a J0 slot held for a lent AES slot or the look-aside share; counted as late until they
  reach the head), and rests until the port is idle after a first beat at the head without its
  response two cycles after the store took the last request (a late response, which this
  engine's store never gives; the unit test's stand-in does).
  Validated first beats (their J0 slots are held at the core for a lent GHASH slot), and every
  first beat at 64 bits or with the iterative AES, are taken when the assembler's registered
  bound of the blocks its window still gives (``win_blocks_o``,
  into ``asm_blocks_i`` of the intake) plus the beats in the intake FIFO (or the exact count of
  the window's frame when the intake holds just its rest) is at most 4 (validate) or 3 (protect).

Assembler (``jice_inl_asm``)
  The data beats of one frame enter a window of 16 + DataBytes bytes, the newest beat on top;
  ``ptr_q`` is the window position of the frame's next byte. A beat enters when the bottom beat
  is consumed (``ptr_q`` plus this cycle's block at least DataBytes), the next frame's first beat
  only when the window is free. A block is the 16 bytes from ``ptr_q`` (a byte shift by the
  registered ``ptr_q``), cut to 16, to the bytes left in the AAD region (AAD_LEN + CONF_OFFSET,
  from the header; a down-counter) or to the frame's end (known once its last data beat is in
  the window); it leaves when it is complete, zero padded and byte reversed into block order.
  AAD blocks start at frame byte 0, text blocks at the text start, so no block mixes AAD and
  text. After the last data block the window is free for the next frame while the tail (LEN,
  with the received ICV when validating) waits in registers. One slot per cycle, in priority
  order: LEN, data block. The window takes a frame's first beat together with the store's
  response, which it takes: key, key size, IV || 1 (``ctr_q``) and the H powers go into
  registers, so the J0 operand leaves from registers on the frame's first hash slot (the
  registered hand-off from the context response to J0). A free window takes a first beat only
  once the previous frame's H powers were taken and no LEN that carries J0 waits. The H powers
  are offered from the next cycle; the item register (a spill register, whose entries also hold
  the J0 bit and the ICV) offers the frame's first hash slot only after they were taken. TEXT
  counters are inc32 of the previous one. At 128 bits a block leaves one cycle after the beat that
  completes it entered the window: first beat into the window in cycle 3, AAD block 0 with J0
  into the item register in 4 and into the core in 5, one slot per cycle after it; the LEN of a
  frame and the next frame's first beat share a cycle, so frames follow each other without a
  free slot.

Result stage (``jice_inl_result``)
  The tail record of a frame with crypto work (direction, context, PN, MALFORMED) is pushed at its
  last ingress beat, before its LEN item, so it is there when the core's result arrives (asserted).
  Every validated frame sends ``{ctx, pn, ok}`` from a register in the cycle after its result; the
  answer joins the result in order (a MALFORMED frame sends ok = 0 and ignores it). The result FIFO
  (4 entries of 131 bits) and the answer FIFO (``MaxFrames`` entries) are bypassed when empty, so
  the egress uses the core's result (or the store's answer) in the cycle it arrives. The oldest
  result is always the one the egress needs next, so a full result FIFO (egress backpressure) only
  leaves the next results in the core and never blocks the egress.

Registered hand-offs on the inline path
  Each register between two units on the path from the J0 slot to the first egress beat adds one
  cycle to EgressDelay, and the 72-cycle bound has none to spare (5 cycles to the J0 slot plus
  EgressDelay 67). Not added, for that reason, on this RTL:

  * tag unit output register -> result FIFO bypass -> egress release (``go``): a register
    instead of the bypass moves the result one cycle later, EgressDelay 68, first beat 73.
  * GHASH hash output into both tag units: ``hash_o`` of ``jice_ghash`` is the XOR of the
    accumulator banks (combinational, about 46 loads a bit: both tag units' entry registers and
    their output bypass). A register there makes R = LA + q + L + 1 = 65, EgressDelay 68,
    first beat 73. The loads could be halved without a cycle by one XOR tree per tag unit; not
    done.
  * context response -> start decision -> J0: the response is used from the store's output
    register into the assembler's key, counter and H-power registers (the J0 slot leaves from
    those); a register in front of the decision moves J0 to cycle 6 (73).

  Finding the cycle elsewhere on the path (the aim of 64 cycles) was not attempted on this RTL:
  the candidates are the context read (request register and RAM output register: 2 cycles
  from the intake to the response) and the item register between the window and the core.
  Before placement these paths have slack (``jice_inl`` alone +666.9 ps, "Timing" above;
  the whole engine, ``make synth UNIT=top``, +296.6 ps on another path); placement was not run,
  so whether they need the registers after placement is not known.

Egress (``jice_inl_egress``)
  The beat buffer (BufDepth entries) and the text buffer (BufDepth blocks) are ``jice_ram_2p``
  FIFOs with a prefetched flop output (``jice_ram_fifo``). Each text block waiting in the text
  buffer belongs to a distinct beat still in the beat buffer (the beat that holds its first
  byte, not yet sent), so the text buffer, as deep as the beat buffer, always takes the core's
  next block: the core's inline output never stops (asserted). The merge makes one output beat
  per cycle: frame bytes from the beat, text bytes from {new block, last block} at the window
  byte ``o16_q`` (a register: 16 - text start mod 16 at the first text beat, then + DataBytes per
  beat and - 16 per new block); a beat takes a new block when its bytes reach past the last one
  and the frame's text reaches that far. Protect: the ICV fills the bytes past the last beat's
  count (a shift by that count) and IcvBeats more beats, the last with the same count; the
  status goes on the last beat. A frame's first beat leaves when the frame is released (section
  "Egress"): the hold (``jice_inl_hold``, fixed-latency AES), a result of the frame (which
  exists only once its last beat is in the buffer), or, with the iterative AES and a frame
  longer than the buffer, no credit left at the ingress. The output FIFO (2 beats) drives
  ``m_axis`` from registers. The counters are updated one cycle after a frame left.

Hold (``jice_inl_hold``)
  Items enter the core one frame at a time, so at most one frame is in its item phase (J0 taken
  to its last item taken: LEN when protecting, TAG when validating). Its age is a counter that
  starts at 1 in the cycle after J0 and rises in every cycle except a cycle of the item phase
  without an item taken (``age_q``); at the end of the item phase the frame moves into a delay
  line of its direction at its age (bit i: age i + 1; a younger frame is never ahead of an older
  one, so no two meet: ``LineFree_A``), where it ages every cycle. At age EgressDelay - 2 (in the
  counter or at the end of the line) the signed count of released frames of the direction
  rises; a frame that starts lowers it. Frames start in order, so within a direction the oldest
  release belongs to the oldest unstarted frame; a frame that starts on its result before its
  release takes the count below zero until the release comes. With an item in every cycle of the
  item phase (the nominal case at 128 bits) the release comes EgressDelay - 1 cycles after J0, as
  the pure delay line did, so no latency figure changes. ``phase_started_o`` (the frame in its
  item phase has started to leave: no frame with a J0 is waiting) feeds ``StartedItemTaken_A``
  in ``jice_inl``.
  "Egress"): the hold (``jice_inl_hold``, a delay line per direction of EgressDelay - 2 cycles
  fed by the J0 slots the core took, with a signed count of released frames per direction), a
  result of the frame (which exists only once its last beat is in the buffer), or, if the frame
  is not complete, no credit left at the ingress. The output FIFO (2 beats) drives ``m_axis``
  from registers. The counters are updated one cycle after a frame left.

EgressDelay
  Cycles from the J0 slot taken by the core to the first egress beat on the port, with
  R = ``inl_res_latency`` = LA + q + L (the frame result after LEN):

  * protect: R + 3. The LEN item follows the J0 slot by ceil(A/16) + ceil(T/16) cycles at 128
    bits (slots are one per cycle and never wait for beats, as the intake runs ahead within a
    frame); at 64 bits by at most the last data beat's index + 2 (blocks wait for beats). The first
    ICV byte is in egress beat floor(N/DataBytes); the result reaches the port one cycle after it
    arrives. The largest difference is 2, so R + 1 + 2.
  * validate: R + EndRspLatency + 4: the same count against the last data beat, plus the request
    register and the store's answer.

  Text blocks need less: a block is on the port LA + 3 cycles after its item, at most 61 cycles
  after J0 at zonal-gateway. Both values are exact: one cycle less makes a frame of the unit test
  pause (planted faults on copies: protect below; validate with the store stand-in at its bound,
  phase "store bound" of ``dv/unit/inline``). A frame
of one slot (a validated frame of 16 bytes, whose J0 rides its LEN item) has no item phase in
the hold: it enters its direction's delay line at age 0 in the cycle of that slot. The iterative
AES has no EgressDelay (whole-frame release).

=====================  ===============  ===============  ===============================
Size                   zonal-gateway    body-controller  mid (128-bit, iterative AES-128)
=====================  ===============  ===============  ===============================
EgressDelay P / V      67 / 74          (whole frame)    (whole frame)
BufDepth (beats)       128              256              128
beat buffer bits       128 x 136        256 x 71         128 x 136
text buffer bits       128 x 129        256 x 129        128 x 129
MaxFrames              16               8                16
intake FIFO            8 x 207 flops    8 x 143 flops    8 x 207 flops
result FIFO            4 x 131 flops    4 x 131 flops    4 x 131 flops
=====================  ===============  ===============  ===============================

BufDepth (``inl_egress_depth`` of ``jice_inl_pkg``) is the next power of two of the larger of
ceil(InlFrameBytes / DataBytes) + 1 (a whole frame of ``InlFrameBytes``, the store and forward
of the iterative AES) and, with the unrolled AES, EgressDelay + 12 (the beats that arrive while
a frame's first beat waits: EgressDelay + 4 from the port to J0, plus the intake and the egress
pipeline; twice EgressDelay at 64 bits, where a block takes two beats). With the default
``InlFrameBytes`` of 2,000 bytes: 128 beats at 128 bits, 256 at 64 bits; 9,216 bytes give 1,024
beats at 128 bits. Under egress backpressure the buffer fills and the ingress stops.

Throughput: one slot and one egress beat per cycle. A frame of B beats at 128 bits needs up to
B + 2 slots (LEN, a block split at the text start), so frames back to back at one beat per cycle
slow the ingress by that much per frame (``s_axis_tready_o`` low before the next first beat); a
frame alone in the port is never stopped. At 64 bits a block takes two beats and the slots keep
up.

Timing (500 MHz): every output to another unit is a register (request FIFO, item spill
register, H powers, context-response ready, replay request, output FIFO, busy); the inputs from
other units go through a few levels of logic into registers, the longest from the store's
response through the start decision into the assembler's key, counter and H-power registers
(their clock-gate enables; the J0 slot then leaves from those registers). Shifts are byte
selects by registered offsets (``ptr_q``, ``o16_q``, the last beat's count); no arithmetic is
wider than 15 bits apart from the wrapping 32-bit counters (one adder each). Synthesis of
``jice_inl`` alone at zonal-gateway with the stock OpenROAD flow's synthesis step and
``syn/config.mk`` (ASAP7, RAM wrappers on the platform's macros, ``SYNTH_HIERARCHICAL`` 1), timed
by ``syn/sta.tcl`` at the slow corner before placement (ideal clocks, no wire load, 30 % of the
period as port delay), on this RTL: worst register-to-register setup slack +666.9 ps at 2.0 ns.
That path is the ingress ready chain: from the assembler's ``top_cnt_q`` (and ``ptr_q``) through
the bytes in the window (``avail``), the block decision (``data_full``, ``emit_data``), the
window's ``ptr_used`` and ``shift_ok`` into ``beat_ready_o``, the head stage's ``go`` and the push
of the egress frame FIFO: 31 cells (about 30 levels of logic, buffers included), 1.30 ns of
logic and 29 ps of setup. The next paths end at the same FIFO's entries (+667.0 ps); the worst
clock-gate enable path (the intake FIFO's read pointer through the head stage into the
assembler's H-power gate) is shorter. Worst path with port delays +450.9 ps (the store's
response ``ctx_start_rsp_ctx_i``, 30 % of the period late, through the J0 item into the item
register). 42,239 cells, 7,442.4 um^2 (standard cells 5,464.5 um^2, 62.5 kGE; 24
``fakeregfile_32x46`` macros for the two buffers), 8,205 flops, 44 ICG cells, no latch. No path
is near 2 ns, so the RTL has no timing change for it; placement and wires are not in these
figures. The ready chain
could lose its second adder if needed later, without a cycle: ``shift_ok`` from ``ptr_q`` alone,
or ``ptr_q`` plus the AAD cut (registers only, beside the block decision), as a block of 16 bytes
or one that ends the frame's data always frees the bottom beat at 128 bits. The run used a copy of
``syn/run_synth`` with an inline
unit in the build folder; the inline port is not a unit of ``make synth``.

Clock gates: every register bank of 64 bits or more whose enable is a valid or a load
condition has its own ``jice_clk_gate`` (the platform's ICG cell at synthesis) instead of an
enable multiplexer; its enable is the load condition, from registers and the handshakes of the
cycle. Banks, with their gate counts (sizes of the Size table above):

=====================  ===================================================================
Clock gates            Bank
=====================  ===================================================================
8                      ingress: intake FIFO entries (clock-gated ``jice_fifo``, 8 entries)
1                      frame header (``f_pn_q``, ``f_ctx_q``, ``f_aad_len_q``,
                       ``f_hdr_q``)
1                      held beats of the ICV strip (``st_data_q``)
1                      beat of a padded frame's ICV end (``pad_data_q``, ``pad_cnt_q``)
1 at 64 bits, else 0   drain beat (64 bits only)
7 (one each)           assembler: window ``win_q``, received ICV ``icv_q``, frame header
                       (``frm_pn_q``, ``frm_dir_q``, ``frm_has_text_q``), tail
                       (``tail_len_blk_q``, ``tail_icv_q``), key ``key_q``, H powers
                       ``hpow_q``, counter ``ctr_q``
2                      item register (clock-gated ``jice_spill_reg``), one per entry
MaxFrames              result stage: tail FIFO (MaxFrames entries)
1                      frame end request ``req_q``
4                      result FIFO (4 entries)
2                      egress: last text block ``cblk_q``, ICV bytes still to send
                       ``icv_rem_q``
2                      output FIFO (2 entries)
R + 3 each             beat buffer and text buffer (``jice_ram_fifo`` of BufDepth
                       entries): R for the RAM wrapper (1 for the hold register of its
                       macro grid, or in flops BufDepth + 1, one per row and one for the
                       read register) and 3 for the output entries
=====================  ===================================================================

In all 29 + MaxFrames (+ 1 at 64 bits) plus the two buffers': at zonal-gateway with
``JICE_ASAP7_MACROS`` 29 + 16 + 4 + 4 = 53 (both buffers over 4,096 bits, on macros), in flops
29 + 16 + 132 + 132 = 309; body-controller with the macros 30 + 8 + 4 + 4 = 46. ``inline_macro``
checks the count of ICG cell models below the port against this table. Narrow control
registers, the request and frame FIFOs and the answer FIFO stay on ``clk_i`` with enables.
``test_en_i`` opens every gate for scan. No gate adds a cycle: each bank loads in the same cycle
as before.

Checks: concurrent assertions on every handshake (inputs and outputs stable while valid and not
ready), on the counted bytes of a beat (``KeepCount_A``: a beat before the last is full
whatever its ``tkeep``), on the beat and frame credits (taken only with a credit,
never above the depth), on the room of every FIFO written without a ready (egress buffer, text
buffer, frame, tail, result and answer FIFOs), on the one-hot item select, on the order of items
(data only after J0, H powers before the first hash item), on the window (a beat enters only over
a consumed beat, pointer range), on the result order (a result only with its tail record, an
answer only for a request), on the text blocks (none after a frame's last one, the last one
taken by the frame's last beat), on the hold counts, and on the protected first-beat admission:
its start request taken by the store in the next cycle (``StartOnTime_A``), none taken while a
start request waits (``NoAdmitInStartWait_A``), the select of the admission equal to the
comparison of the horizons as seen in the cycle (``OpenSelect_A``), the first beat at the head
on time (``AdmitOnTime_A``, above).

Key material
============

The port holds key, H and SCI material only in the assembler (``jice_inl_asm``, instance
``u_asm`` of ``jice_inl``):

=============================  ================================================================
Register                       Contents
=============================  ================================================================
``key_q``, ``key_size_q``      the key of the frame being assembled, loaded from the context
                               response with its first beat and put on its J0 slot and TEXT
``ctr_q``                      the counter, SCI || PN || counter, loaded with J0 (the SCI of the
                               response) and incremented (inc32) by each TEXT item
``hpow_q``                     the frame's H powers, loaded with J0 and offered to the core
                               until it takes them (``hpow_valid_q``)
``u_out.a_data_q``,            the two entries of the item register (``jice_spill_reg``):
``u_out.b_data_q``             a J0 or TEXT item carries its frame's key and counter in
                               ``aes_op``; an AAD, LEN or TAG item a zero ``aes_op``
                               (``OperandOnlyCipher_A``)
=============================  ================================================================

No other register of the port holds key, H or SCI bits: the ingress, the result stage and the
egress see frame bytes, the PN, the context number and the ICV; the context response is read at
the store's output and not copied (the J0 item takes its key and SCI from it into the item
register, ``key_q`` and ``ctr_q``).

On ``key_purge_i``, the context store's one-cycle pulse at the end of every zeroize and install
(after the drain of the frames of that context that read the old word, before the key-load
response), the assembler clears in the same cycle:

* ``key_q``, ``key_size_q`` and ``ctr_q``, unless a frame may still emit TEXT items with them
  (its J0 has left and its data is not done; LEN and TAG carry no operand);
* ``hpow_q``, unless the H powers wait for the core (``hpow_valid_q``);
* each entry of the item register that holds no item after that cycle.

A register that is left holds the work of a frame in flight: the drain has ended every frame of
the operation's context that read the old word before the pulse, so that frame is of another
context or read its context after the store's write; it is not the erased key, and the next
frame's J0 overwrites it. Assertions: ``PurgeIdle_A`` (a purge in an assembler without a frame,
tail, item or H powers leaves ``key_q``, ``key_size_q``, ``ctr_q`` and ``hpow_q`` zero),
``PurgeKeepsFrame_A`` (a purge never changes the key or the SCI of a frame that emits items),
``ClearA_A`` and ``ClearB_A`` (clock-gated ``jice_spill_reg``, the empty entries). The unit test
probes
the registers (hierarchical references ``u_dut.u_asm.key_q``, ``u_dut.u_asm.hpow_q``,
``u_dut.u_asm.ctr_q`` and the ``aes_op.key`` and ``aes_op.ctr`` fields of
``u_dut.u_asm.u_out.a_data_q`` and ``b_data_q``): purge pulses at random under all traffic must
leave every frame intact, and in an idle port, with the last frame's key, SCI and H powers in
the registers and a TEXT item's key in an item-register entry (checked first; the test stalls
the core stand-in during the last frame's first TEXT item so that the second entry takes the
next one), one pulse must zero all of them.

What was run
============

Unit test ``dv/unit/inline`` (zonal-gateway), ``dv/unit/inline_bc`` (body-controller) and
``dv/unit/inline_mid`` (the mid configuration), ``dv/bin/run_test DIR``: ``jice_inl`` with
stand-ins written in the testbench from the interfaces above: a context store (a table of
contexts with key, H powers, SCI, policy, replay window and both next PNs; the start and end
read-modify-writes as specified; optional request stalls and extra answer delays) and a crypto
core (AES and GHASH of the reference model classes; the item contract checked item by item,
including J0, counters, the key on J0 and TEXT items and a zero AES operand on AAD, LEN and TAG
items, byte counts, flags, the length block and the H powers; an output
block LA + 1 and a result LA + q + L cycles after their items, LA = 56 at zonal-gateway, 64
at body-controller and 44 at mid, the latter two with at most 4 items per LA window as an
iterative AES; random input stalls; the clock-gate cycle after an idle period). Expected egress
frames come from the testbench's own frame transform (GCM of the reference model over the AAD
and text regions of this specification), in frame order. Every egress byte, tkeep, tlast and
tuser is checked, continuity for frames taken without an ingress gap (when the stand-ins keep
their fixed latencies, or always with the whole-frame hold), the PN threshold events, the frame
counters after each phase, idle at the end; watchdogs on the cycle count and on egress stalls.
Phases: isolated frames (latency), a sweep of every mode, direction, offset (0, 30, 50, random),
AAD_LEN 20 and 28 over lengths 1..100 (1..64 at mid) and 127..1,600, back to back and with gaps;
every start error (MODE 3, offsets outside INL_CONF_OFS, AAD_LEN 19 and 65, reserved bits, CTX
out of range where NumContexts < 256, no key, each policy denial, context error with and without
a key, PN exhaustion), end errors (every length 1..46, frames of 16,383 and over 16,383 bytes,
MALFORMED frames that must not move the replay state), forged frames (ICV, text, header and
SecTAG PN byte flipped, sideband PN different), replayed frames (same PN, below the window,
PN 0), frames of one context back to back, jumbo frames of 9,216 bytes, random traffic (1,500
frames at zonal-gateway) with ingress gaps, egress backpressure and stand-in stalls, long egress
backpressure (3,000 cycles), reset under traffic, rekey with frames in flight, policy and context
errors among traffic, key purge (section "Key material": pulses at random in five of every
thousand cycles through every phase, one in five cycles over 200 short frames under core stalls,
then the check in an idle port). The context-store stand-in gives its flags without precedence
(POLICY_FAIL from the policy bits also on a context without a key, PN_EXHAUST also with a context
error), so the port's precedence is checked; with a context error it leaves the key and H powers
in the record (the store zeroes them), so a frame that used them would reach the core stand-in.

* Rekey with frames in flight: eight key-load writes (six installs, two zeroizes, each followed
  by an install), alternately on contexts with replay windows 100 and 32, each issued once the
  stand-in has answered the frame start of the last of six to seven long frames of the context
  (validated and protected, 300 to 1,500 bytes, among validated frames of another context). The
  stand-in marks the validated frames of the context past their start and serves their frame
  ends from the replaced receive state, as ``ctx.rst`` specifies. The new initial PN is far above
  or far below the old state, so the frames in flight pass (or, below the old window, fail) only
  against the old state; the frames after the write use the new key (the core stand-in checks the
  key of every J0 and TEXT item of every frame), a PN below the new window or a PN of the old key is
  REPLAY_FAIL, and after a zeroize the frames get NO_KEY. The phase fails if no frame of the
  context was in the port at a write or no frame end used a replaced state.
* Policy and context errors among traffic: 240 frames, about a third of them on contexts that
  forbid inline frames, protect or validate, or with a context error (with a key and without),
  back to back with good frames of every mode; the context error of the keyed context comes in
  the record's ``ecc_error`` alone, without the flag. Every refused frame leaves zeroed with its
  flag and the frames around it are unchanged.

Results (``dv/bin/run_test``, this RTL): PASS at all four builds: ``dv/unit/inline``
(zonal-gateway) 8,083 frames out in 179,871 cycles, 1,557 purge pulses, 22 frames of the context
in the port at the eight key-load writes, 13 frame ends served by a replaced state;
``dv/unit/inline_bc`` 7,361 frames in 1,773,425 cycles (15,128 pulses; 10 and 8);
``dv/unit/inline_mid`` 5,433 frames in 977,648 cycles (8,811; 10 and 8); ``dv/unit/inline_macro``
(zonal-gateway with ``JICE_ASAP7_MACROS`` and ``JICE_ASAP7_CELLS``: the platform macro and ICG
cell models, 44 ICG instances in the port before the buffers' gates) 7,083 frames in 131,099 cycles
(1,306; 22 and 12).
First ingress beat to first egress beat at zonal-gateway 72 cycles (protect, target 72) and 78 to
80 (validate, EndRspLatency 6), the last ICV byte one beat after the last payload byte (target 16),
with the core stand-in's frame result at LA + q + L.
With the gated buffers (RAM FIFOs) and the exact count: ``dv/unit/inline``, ``inline_bc`` and
``inline_macro`` pass, the last with 52 ICG cell models below the port as the clock-gate table
gives; ``inline_mid`` was not rerun.

With the store's start hold and the core's gap request (this RTL; the stand-ins announce their
start-request stalls a cycle ahead and raise gap requests in the stall phases): PASS at all four
builds, ``dv/unit/inline`` 8,801 frames out in 178,335 cycles (217 protected J0 slots after a
cycle without a slot while a gap was requested), ``inline_bc`` 8,081 in 1,632,706,
``inline_mid`` 6,157 in 915,495, ``inline_macro`` 7,800 in 136,793 (at body-controller and
mid, where no horizon is kept, the port ignores the stand-in's gap requests). At the top level
(zonal-gateway): ``top_inline_latency_kl`` (back-to-back 64-byte protected streams with
key-load operations of other contexts) PASS: KL_READ_PN at every phase 0 of 6,000 protected
frames over 72, the PN reads, sets and zeroize one of case (b) 0 of 1,800, the installs of case
(c) 2 of 600 at 73 (each the frame whose J0 slot waits behind the install's lent AES slot), the
others at 72; the RTL before gave 1,920 of 6,000 and 1,581 of 1,800 frames at 73, and in case
(c) 22 frames at 74 and 8 at 73. ``top_inline_latency`` 0 of 6,150 protected frames over 72,
``top_inline_install`` responses after 89 to 95 cycles, ``top_perf``'s 48 inline lines as
before (6.000 and 96.000 cycles per frame, worst first beat 72, validate 79). Planted faults on
copies of this RTL: the start hold left out of the admission (``top_inline_latency_kl``:
``StartOnTime_A`` fires) and ``CS_PREP`` issuing without waiting for an empty C stage
(``dv/unit/ctx``: ``SetAfterEmptyC_A`` fires) are caught; protected J0 slots held again for
lent GHASH slots is not (``top_inline_latency_kl`` passes with 8 frames of case (c) at 73, which
its bound of 73 for frames whose J0 slot falls inside an install allows).

Frame ends beside key-load operations (the context store's frame-end rule: a frame end refused
once goes before a frame start; ``EndRspLatency`` 6; validate hold R + EndRspLatency + 4 = 74):
``top_inline_kl_continuity`` failed on the tree before the rule, 57 error lines at its seed 4242
and 74 at seed 99, every one a validated frame with a gap of 1 to 5 cycles within 0 to 8 cycles
of a key-load operation (frames with a gap per stream at seed 4242: 5, 3, 0, 0, 8, 8 and 2); on
this RTL 0 frames with a gap in 11,509. ``dv/unit/ctx`` with its frame-end check failed on the
tree before the rule (the check's first form, whose stand-in could offer a frame end in the
cycle after a take): 89 of 1,009 frame ends waited 5 to 8 cycles; on this RTL it passes, waits
{0: 212, 1: 572, 2: 133, 3: 42, 4: 12}, and so does ``ctx_bc``. ``dv/unit/inline`` fails on a
copy with the validate hold one cycle shorter (phase "store bound": validated frames of 37 to
48 bytes pause). Passed on this RTL (``dv/bin/run_test``): ``top_inline_vectors``,
``top_inline_errors_steps``, ``top_inline_latency_kl``, ``top_inline_continuity``,
``top_inline_install``, ``dv/unit/inline``, ``inline_bc``, ``inline_mid``; ``inline_macro`` is
a listed known failure; ``top_perf`` (a listed known failure for a look-aside line alone):
protected first beat 72, streams 6.000 and 96.000 cycles per frame in both directions,
validated first beat 80 alone and 79 (64 bytes) and 80 (1,514 bytes) in the streams.

Planted faults, each on a copy of the tree in the build folder, all caught. On this RTL: the key
put on every item again with ``OperandOnlyCipher_A`` removed (``dv/unit/inline``: the core
stand-in reports AAD items that carry an AES operand); INL_ERR counting MALFORMED frames alone
(``dv/unit/inline``: the counter check after the short-frame phase, 1,186 against 1,219); the
store's frame end ignoring an uncorrectable PN word (``replay_ok`` of ``jice_ctx_pn``,
``top_inline_ecc``: the store's ``NoWriteFromCorrupt_A`` fires; with it removed, the scoreboard
reports the validated frames of the second round, which leave without REPLAY_FAIL; in the first
round the corrupt receive next PN fails them anyway). On the RTL
before the AES operand was limited to J0 and TEXT, against ``dv/unit/inline`` at zonal-gateway:
the counter (SCI) never cleared by a purge
("purge: ctr_q (SCI) not cleared"); the key never cleared, with ``PurgeIdle_A`` removed (the idle
check reports ``key_q`` and ``ctr_q``); the record's ``ecc_error`` ignored (``J0Rsp_A``
fires; with ``J0Rsp_A`` and ``J0EccError_A`` removed, the core stand-in reports J0 items of
frames that must send none); and, in the testbench, a context-store stand-in that serves the
frames in flight from the new receive state (the rekey phase reports their REPLAY_FAIL flags).

Planted faults on the earlier RTL (before the intake split, the clock gates and the key purge),
each on a copy of ``rtl/inline`` against this test at zonal-gateway or body-controller (build
folder only, not a project target): 34 one-line faults in the six
modules (PN byte order, ICV and text offsets, tkeep of the ICV beat, credit returns, the strip
window and its short-frame cases, the hold one cycle short in each direction, the release rule,
start-error precedence, the MALFORMED and replay rules, the frame end of every validated frame,
counters, the assembler's pointer, AAD count and end of frame, the frame position of the intake,
the drain cycle, the hold lanes). 32 were caught; two are equivalent (a limit of ``<`` against
``<=`` where both give 16; a 128-bit counter increment that cannot differ from inc32 with J0
ending in 1 and at most 1,024 blocks). Six first survived and led to new checks or a simpler
design: a MALFORMED frame with a good ICV on a context with window 0; a context error on a
context without a key; the stand-in's raw POLICY_FAIL and PN_EXHAUST flags; MALFORMED validated
frames with PN 0; a release term that a frame's result already implies (removed, now an
assertion). The credit-leak fault was caught only by the cycle limit.

Top level, with the real context store and crypto core (``dv/bin/run_test`` on each folder, this
RTL): ``top_inline_vectors`` (326 of 326 vector cases), ``top_inline_replay``,
``top_inline_errors``, ``top_inline_random`` and ``top_inline_ecc`` at zonal-gateway, and the same
five with ``_bc`` at body-controller, pass (the runs of this RTL are listed below).
``top_inline_replay`` also installs and zeroizes a context while its frames are in the port,
among frames of another context (test header): the frames in flight are checked against the old
receive state and the frames after the write against the new one; on a copy of the context store
whose key-load writes mark no frame, the test fails (a frame in flight leaves without its
REPLAY_FAIL).

* ``top_inline_random``: besides installs between a context's frames, installs that land on its
  frames in flight: the generator keeps off the context until the store has taken the frame
  start of every frame of it queued so far (a count of the store's start-request handshakes per
  context from the test probe ``jice_ctx_bind``), then the install goes without waiting for them
  to leave; they finish with the old key and receive state, as the model predicted them when they
  were queued, every later frame uses the new state, checked frame by frame. The test fails if no
  install meets a frame of its context in the port. Drain points (the inline frames stop, the
  port empties, look-aside jobs go on) compare the frame counters during the traffic.
* ``top_inline_ecc(_bc)``: frames on a PN word with an uncorrectable error (section "Errors",
  context store "ECC"), three rounds with the double-bit error in code word 0 (lowest acceptable
  PN), code word 2 (window) and one data and one check bit of code word 0: every frame start
  of the context reads the PN word, so validated frames (forged or not) and protect frames leave
  with CTX_ERR alone, a later frame fails too (nothing rewrote the word), IRQ_STATUS.CTX_ECC set,
  CTX_ECC_ERR names the PN word and the context, CTX_ECC_CORR 0; a new install rewrites the word.
  The reference model predicts these frames from its PN-word error flag (``pn_err``). Since a
  validated frame's start reads the PN word (extended PNs), frame ends on a corrupt word happen
  only for frames that started before the error: the context store's unit test covers them
  (ECC section: a frame in flight finds the flipped bits at its end); the planted fault above was
  run on the test's earlier form and not again.
* The frame counters are compared whenever the port has drained in ``top_inline_replay``,
  ``top_inline_ecc`` and the drain points of ``top_inline_random``, and at the end of every
  test. ``top_inline_errors_steps`` is ``top_inline_errors`` with the counters compared after
  each of its drained steps (``+step_counters``). Both pass at seed 35 on this RTL
  (``dv/bin/run_test``).

Continuity and end errors (``dv/bin/run_test`` on each folder, this RTL, the hold that counts
progress, store and forward, RX_ERR and ``tkeep``): ``dv/unit/inline``, ``inline_bc`` and
``inline_mid`` pass (zonal-gateway: continuity checked in every phase, also under the crypto-core
stand-in's item and H-power stalls and with the store stand-in holding frame ends up to its
bound, 11,959 of 12,193 frames out checked, the others paused by the source inside or in the port
at a reset; first-beat latency 72 protect and 78 to 80 validate; body-controller 139 to 1,553
cycles protect and 144 to 1,558 validate, store and forward); ``inline_macro`` is a listed known
failure (``known-issues.rst``). ``top_inline_continuity``
(zonal-gateway): 960 frames, all 960 checked for continuity, 252 of them stalled at the
ingress by the port, 96 long egress stalls; longest ``tready`` low with the egress free 2
cycles (64-byte streams) and 12 (21-byte stream). ``top_inline_continuity_bc`` (on the RTL before the frame-end rule of the
context store, not rerun for this paragraph): 960 frames, 912 checked (the 48 longer than ``InlFrameBytes`` are not owed continuity), 895 of them stalled at
the ingress; longest ``tready`` low with the egress free 51 to 52 cycles.
``top_inline_upstream`` (362 frames, 74 with RX_ERR, 72 with a ``tkeep`` violation) and
``top_inline_upstream_bc`` (242, 50, 48) pass, and at body-controller ``top_inline_vectors_bc``,
``top_inline_errors_bc``, ``top_inline_replay_bc`` and ``top_inline_cross_bc`` pass with every
frame checked for continuity, including the frames the port stalled. ``top_inline_vectors``,
``top_inline_errors`` and ``top_inline_errors_steps`` pass at zonal-gateway. Planted fault, on a
copy of the tree in the build folder: the hold counting every cycle as progress (the stalls of
the item phase not taken off) fails ``dv/unit/inline`` (protected frames of the rekey phase,
whose core stand-in stalls items before the frames start, pause inside the egress).

Not run: formal proofs of the port's control blocks and a coverage run on this RTL;
``inline_macro`` (the ICG count of the larger body-controller buffers is not checked at
zonal-gateway, where the sizes did not change) and ``make perf``.
Inline slots (J0 on the first hash slot, the received ICV beside LEN, the first-beat admission
of the intake, the egress hold one cycle shorter), this RTL: ``dv/unit/inline`` (zonal-gateway)
passed, 178,845 cycles, first ingress beat to first egress beat 72 cycles for every isolated
protected frame and 78 for every validated one, every frame taken without an ingress gap checked
for continuity (the hold of 67 and 72 cycles after the J0 slot leaves no pause), with the core
stand-in checking the slot contract. ``make perf`` (``top_perf``): the figures of "Crypto core",
section "Inline slots", and "Cycle budget of the targets"; the validate stream figures are listed
misses. Not run on this RTL: ``top_inline_install``, ``top_inline_vectors``, ``top_inline_random``
and the other top-level inline tests, ``dv/unit/inline_bc``, ``inline_mid``, ``inline_macro`` and the
top-level inline tests at body-controller (the time ran out on a loaded machine).

Not run: formal proofs of the port's control blocks and a coverage run on this RTL.

The two paragraphs above describe the egress rework and the inline slots each on its own tree.
On the merged RTL the hold gained the one-slot frame (the first merged runs of
``dv/unit/inline`` and ``inline_macro`` stopped on ``LastInPhase_A``, a validated 16-byte frame's
LEN item carrying its J0) and the validate margin of one cycle (``top_inline_errors_steps``
paused two validated frames); validated frames then left 79 cycles after their first ingress
beat (80 since the store's frame-end bound, paragraph "Frame ends beside key-load operations"). The merged tree's runs are those of ``make check`` (``bash .ci/run``) and the figures of
``make perf`` (``top_perf``).

Short length, padding and the status word (``dv/bin/run_test DIR`` on each folder, this RTL,
the tree with the SL rules and the 17-bit status word):
``dv/unit/inline`` and ``dv/unit/inline_bc`` pass, with a short-length phase (secure data of 1,
2, 15, 16, 17, 31, 32, 46, 47 and 48 octets in four modes and both AAD lengths, validated frames
padded by 0, 1, 15, 16, 17 and 1..64 octets, SL octets that do not fit, frames cut in their ICV,
no secure data; 560 frames meant good, each checked against the model, for continuity too) and
the sink checking the status word (flags, direction, context) of every frame: zonal-gateway 8,801
frames out in 181,448 cycles, body-controller 8,081 in 1,610,432. ``dv/unit/model_inline``
passes (the SL table of this section case by case, and every vector case). ``top_inline_sl``
(zonal-gateway: 1,896 frames, 768 of them padded, 648 with an SL octet that does not fit or a
cut) and ``top_inline_sl_bc`` (1,264, 512, 432) pass; ``top_inline_vectors`` and
``top_inline_vectors_bc`` pass all 413 cases (58 padded ones); ``top_inline_upstream``,
``top_inline_upstream_bc``, ``top_inline_continuity`` and ``top_inline_continuity_bc`` pass (the
longest ``tready`` low with the egress free as before: 2, 3 and 14 cycles at zonal-gateway, 101,
51 and 53 at body-controller); ``top_inline_errors`` passes at its seed 35 (its listed failure,
``LastInPhase_A``, did not recur: the stimulus now carries SL octets that fit, so the frames and
their timing differ; the cause of the listed failure was not analysed); ``top_inline_random``,
``top_inline_replay``, ``top_inline_cross``, ``top_inline_xpn``, ``top_inline_install``,
``top_keys_policy`` and ``top_keys_ecc`` pass, and at body-controller ``top_inline_replay_bc``,
``top_inline_cross_bc``, ``top_inline_xpn_bc``, ``top_inline_errors_bc``,
``top_inline_random_bc``, ``top_keys_policy_bc`` and ``top_keys_ecc_bc``; ``top_inline_ecc``
and ``top_inline_ecc_bc`` pass with the model's CTX_ERR for validated frames on an uncorrectable PN word (a frame start reads
the PN word in both directions, "Errors") and the PN word's layout of the context store (check
bits of code word 0 at 170:163, the window at 161:130); ``top_perf_bc`` passes
(INFO lines ``inline_short_protect_first_beat_latency`` 124 and
``inline_short_padded_validate_first_beat_latency`` 129 cycles at body-controller);
``top_perf`` ends as its listed known failure (the validate stream lines), with the protect
target lines met (72 cycles to the first egress beat) and the INFO lines
``inline_short_protect_first_beat_latency`` 72 and
``inline_short_padded_validate_first_beat_latency`` 79 (cycles, AES-256, frames alone in the
port). The scoreboard of every top-level inline test checks each frame's status word against
the model's flags and the frame's sideband context and direction. The generator
``gen_macsec.py --check`` matches the committed file under Python 3.11.7 and 3.13.5 (venvs with
``dv/requirements.txt``'s cryptography and scapy). ``dv/unit/inline_mid`` and
``dv/unit/inline_macro`` pass (53 ICG cell models below the port, as the clock-gate table
gives). Planted faults, each on a copy of the tree in the build folder against
``dv/unit/inline``, all caught: padding never dropped (``sl_end`` held low: the forged-header
frames whose SL octet a flip changed, then the short-length phase, leave with the wrong
length), the SL end check removed from MALFORMED (frames of the sweep leave with an ICV and no
flag), the status word's context held at zero and the direction of a protected frame's last
ICV beat inverted (the sink's status-word check on the first frames).
``top_perf`` on a copy of the tree before these changes gives the same validate stream figures
(7.065 cycles per 64-byte frame). Not run on this RTL: ``top_inline_errors_steps``, formal and
coverage; ``make synth`` of the port was not run after the SL logic (its paths were not
timed).

First-beat admission with the window and egress horizons (protected frames), the inline depths
of the crypto core at 16, and ``AdmitOnTime_A``, this RTL, ``dv/bin/run_test`` on each folder:
``top_inline_latency`` passes at its seed 73 and at seeds 5 and 1234 (worst 72 cycles over every
stream, 0 of 6,153, 6,149 and 6,162 protected frames over 72; before: 79 in stream (a), 79 to 81
in the trains of 21 to 48 bytes, 76 to 77 after a validated 600-byte frame, 73 to 78 in the
random streams); ``top_perf`` (the figures of "Latency and priority", every line MET but the
listed half-decryption line of the key-change jobs) and ``top_perf_next`` (every line MET but
the listed eight-message CMAC line; XPN protect 72 alone and over both streams, 6.000 and
96.000 cycles per frame) are known failures for those lines only; ``top_inline_vectors`` (413
of 413), ``top_inline_errors_steps``, ``top_inline_errors``, ``top_inline_install`` (installs
answered after 90 to 93 cycles, bound 169), ``top_inline_share`` (72 with N = 0, 73 with N > 0,
as before), ``top_inline_share_bound``, ``top_inline_continuity`` (longest ``tready`` low with
the egress free 2, 2 and 12 cycles), ``top_inline_random``, ``top_inline_sl``,
``top_inline_cross``, ``top_inline_xpn``, ``top_inline_xpn_thresh``, ``top_inline_replay``,
``top_inline_upstream``, ``top_inline_ecc``, ``top_keys_rotate``, ``dv/unit/inline`` (8,804
frames out in 182,414 cycles), ``dv/unit/inline_mid`` and ``dv/unit/core`` pass at
zonal-gateway and the mid configuration; ``top_inline_vectors_bc``, ``top_inline_continuity_bc``
(101, 45 and 53 cycles), ``dv/unit/inline_bc`` and ``dv/unit/core_bc`` at body-controller. Of
these, the zonal-gateway top-level tests, ``dv/unit/inline_mid`` and ``dv/unit/core`` ran on the
RTL before the last change of ``AdmitOnTime_A``'s rest condition (a check only, which made
``dv/unit/inline`` pass; the design and the figures do not depend on it), the others on this
RTL; ``top_inline_latency`` (seed 73: the same figures), ``top_inline_errors_steps`` and
``top_inline_install`` passed again on this RTL. Not run on this RTL: ``inline_macro``, the
other body-controller inline tests, formal proofs, coverage, mutants and ``make synth`` (the
horizons' adders and the 16-entry inline buffers of the core are not timed).
