=========================================
Crypto core (``rtl/core``, ``rtl/tag``)
=========================================

``jice_gcm_core`` takes two item streams, the look-aside jobs of the formatter and the inline frames
of the inline port, and turns them into output blocks and one result per job or frame on the
stream's own outputs. It holds the AES pipeline (``jice_aes``), the GHASH unit (``jice_ghash``,
specified in "GHASH unit"), the delay FIFO beside the AES, one output side per stream
(``jice_gcm_out``: credits, FIFOs and a tag unit ``jice_tag``), the look-aside GHASH pending FIFO,
the H-power tables, the lent GHASH slots and the clock gate of the AES and GHASH.

Modules, one per file, listed in ``rtl/core/core.f``:

======================  ==========================================================================
Module                  Function
======================  ==========================================================================
``jice_gcm_core``       the core: AES, delay FIFO, keystream XOR and dispatch by stream, pending
                        FIFO, GHASH, clock gate, activity and idle
``jice_gcm_admit``      AES input arbitration: inline item, lent AES slot, look-aside item
``jice_gcm_hpow``       H-power tables: look-aside sets by job tag, inline sets in frame order
``jice_gcm_lend``       lent GHASH slots: round robin of IV hash and raw products, slot register
``jice_gcm_out``        output side of one stream: credits, output-block and job-info FIFOs
``jice_gcm_credit``     credit counter of one FIFO written without a stall
``jice_gcm_fifo``       delay, output-block and job-info FIFO: gated flop entries up to 16 entries
                        and 4,096 bits, RAM storage above
``jice_tag``            tag unit (``rtl/tag``): E(K,J0) and hash entries, compare, result register
``jice_gcm_core_pkg``   what does not depend on the configuration; the depths are localparams of
                        ``jice_gcm_core`` from its parameter ``Cfg``
======================  ==========================================================================

The common cells ``jice_ram_fifo``, clock-gated ``jice_fifo``, ``jice_ram_2p``, ``jice_rr_arb`` and
``jice_clk_gate`` come from ``rtl/common``. References: NIST SP 800-38D, sections 6.5 (GCTR), 7.1
and 7.2 (tag, truncation, verification); "A Design of High-Performance AES-GCM Authenticated
Encryption Hardware Core in 90 nm CMOS Process" (translated title), section on clock gating; the
inline port specification ("Inline stream port"), section "Interfaces".

Data flow
=========

::

   inl_item ---+  inline first (when its credits allow)
   hkey_aes -----+--> AES input --> jice_aes (LA cycles) --+--> hkey_aes_res (lent slot)
   item -------+  look-aside last      |                  | keystream
                                       +--> delay FIFO (stream, item) --> dispatch by stream
                                                                              |
        +------------------- look-aside: u_la_out -------------------+       |
        |  output-block FIFO -> oblk, tag-unit entries, info FIFO,   |<------+
        |  jice_tag -> jres, credits                                 |       |
        +------------------------------------------------------------+       |
        +------------------- inline: u_inl_out ----------------------+       |
        |  output-block FIFO -> inl_oblk, tag entries, info FIFO,    |<------+
        |  jice_tag -> inl_res, credits                              |       |
        +------------------------------------------------------------+       |
                                                                              | AAD, TEXT, LEN
      look-aside blocks -> GHASH pending FIFO --> jice_ghash (stream 0)  <----+
      inline blocks ----------------------------> jice_ghash (stream 1)
      hpow (job tag) -> look-aside H-power table --+--> GHASH H-power port (stream 0)
        first-block tags (AES output) -------------+
      inl_hpow -> inline H-power ring -------------> GHASH H-power port (stream 1)
      iv_hash, hkey_mul --> jice_gcm_lend (round robin, slot register) --> lent slots of jice_ghash
      jice_ghash hash of stream s --> tag unit of the stream's output side

Each admitted item enters the AES (its counter block and key; the cipher datapath is enabled for
J0 and TEXT only, ``in_active_i``) and, in the same cycle, the delay FIFO (the item and its
stream). The AES keeps the order and has no stall, so each AES output of an item pops the delay
FIFO head; the stream bit routes the result. An assertion (``AesOrder_A``) checks that order
against a record of its own: each source handshake (inline item, lent slot, look-aside item, as
the sender sees it) pushes that source's input into a shadow FIFO, and each AES output must
match its oldest entry (a lent slot exactly when the AES meta bit says so, otherwise the delay
FIFO head with its stream), so a wrong selection, a lost or repeated delay entry or a reordered
one fails. A checker bound into every ``jice_ram_fifo`` by the test benches
(``dv/env/jice_ram_fifo_order_bind.sv``) compares each popped entry with the oldest pushed one
(the delay FIFO is one at zonal-gateway). Routing by item kind:

=========  =====================================================================================
Item       At the AES output
=========  =====================================================================================
J0         keystream = E(K, J0) to the stream's E(K,J0) FIFO; an inline slot whose delay entry
           has the J0 bit (the frame's first AAD or LEN item, section "Inline slots") sends its
           keystream there and its item on as the table says for its kind
AAD, LEN   ``data`` to GHASH (LEN has ``hash_last``): look-aside through the pending FIFO,
           inline straight into GHASH
TEXT       out = (data XOR keystream) with the bytes past ``nbytes`` zeroed; the block goes, byte
           reversed into bus order, to the stream's output-block FIFO (``last`` = ``text_last``);
           the ciphertext goes to GHASH: ``out`` when encrypting, ``data`` (masked) when
           decrypting. An item with an error status writes a zero output block.
TAG        nothing but the job info (its ``data`` is the expected tag)
END        nothing but the job info
job_last   the whole item to the stream's job info FIFO (any kind); inline: written when the
           LEN item is admitted, not at the AES output (section "Inline slots")
=========  =====================================================================================

AES input order
---------------

One item per cycle enters the AES, by priority:

1. an inline item, in the cycle it is valid, when the gate is open, the delay FIFO has room and
   the inline stream holds a credit for every entry the item will write (strict priority at
   block granularity: a look-aside job in flight is paused between two of its items, never
   drained first; an inline item without credits lets the others go, so a stalled inline egress
   never stops the look-aside path);
2. the lent AES slot ``hkey_aes`` (E(K, 0^128) of a key install), marked by the AES meta bit; it
   takes no delay-FIFO entry and returns on ``hkey_aes_res`` in the cycle it leaves the AES.
   Once it has lost the AES input to an inline item it goes ahead of the next inline J0 item
   (section "Lent slots under inline traffic");
3. a look-aside item with its credits and a delay-FIFO entry.

``inl_item_ready_o`` depends on registers (gate, delay FIFO, AES, credit counters, the lent
slot's wait) and on the kind and flags of ``inl_item_i`` (the credits it needs, J0);
``item_ready_o`` and ``hkey_aes_ready_o`` also on ``inl_item_valid_i``, a valid of another port,
never on their own.

GHASH and the lent slots
------------------------

Both streams give GHASH first and last flags only; each stream's look-ahead in ``jice_ghash``
selects the tail powers. The multiplier takes an inline block first, then a lent slot, then a
look-aside block ("GHASH unit", section "Streams and slot priority"). An inline block therefore
never waits at GHASH and the inline stream has no pending FIFO (an assertion checks that GHASH takes
every inline block in the cycle it leaves the AES). Look-aside blocks wait in the pending FIFO. The
lent GHASH sources ``iv_hash`` (formatter IV hash, lend id 0) and ``hkey_mul`` (H-power raw product,
lend id 1) share the GHASH lend port through ``jice_gcm_lend`` (``jice_rr_arb`` and a two-entry slot
register, the common clock-gated ``jice_spill_reg`` with ``key_purge_i`` as its clear); the results
return on ``iv_hash_res`` and ``hkey_mul_res`` by id.

Inline slots: overlap and cycle budget
--------------------------------------

A frame needs the AES for J0 and its TEXT blocks and GHASH for its AAD, TEXT and LEN blocks; the
tag unit needs the expected ICV of a validated frame. Items that use only one of the three need
not take a cycle of the others. The inline stream therefore gives the core *slots*, one per cycle:
an AAD, TEXT or LEN item (``inl_item_i``, the GHASH block of that cycle) with two fields beside it:

* ``inl_item_j0_i``: the slot also carries the frame's J0. It is set on the frame's first hash item
  (``hash_first``), which is an AAD block (every frame starts with at least one header byte) or,
  for a validated frame of exactly 16 bytes, the LEN item; never on TEXT. ``inl_aes_op_i`` is then
  J0's operand (IV || 1 and the frame's key): the AES, otherwise idle in an AAD or LEN cycle,
  computes E(K, J0), and the delay entry's J0 bit sends the keystream to the inline tag unit
  while the item goes to GHASH as usual.
* ``inl_icv_i``: with a validated frame's LEN (``dir`` set), the received ICV in block order. The
  LEN item carries ``job_last`` in both directions, and the inline output side
  (``jice_gcm_out`` with ``InfoAtAdmit``) writes the frame's job info in the cycle the LEN slot is
  admitted: kind TAG and the ICV as ``data`` for a validated frame, the LEN item itself for a
  protected one. The ICV never passes the AES or the delay FIFO; the info waits in the job-info
  FIFO until the frame's hash reaches the tag unit (its credit is taken at admission as before).

Cost of a frame in core cycles: its GHASH blocks, ceil(A/16) + ceil(T/16) + 1, with A the AAD
bytes and T the text bytes. J0 and the ICV ride slots that exist anyway; the AES is busy in
1 + ceil(T/16) of them. GHASH order per frame is kept (AAD, text, LEN), as the slots of a frame
enter in that order and the AES keeps the order. The inline stream takes the AES input in every
slot cycle (a J0 slot and a TEXT slot need the cipher, an AAD or LEN slot the delay entry), so
look-aside items take the cycles between the inline slots, as before.

=====================================  =========  =========  ==============================
Frame (zonal-gateway, 128-bit beats)   slots      AES        ingress / egress beats
=====================================  =========  =========  ==============================
64-byte clear frame, protect           6          4          4 / 5
  (AAD_LEN 28, 36 data bytes)
64-byte clear frame, validate          6          4          5 / 4
1,514-byte clear frame, protect        96         95         95 / 96
1,514-byte clear frame, validate       96         95         96 / 95
=====================================  =========  =========  ==============================

Before, every item took an AES slot: J0 + AAD + TEXT + LEN (+ TAG), 7 and 8 cycles for the
64-byte frames. The bound of a stream is max(slots, ingress beats, egress beats) per frame: 6
cycles for 64-byte frames in both directions (the targets of ``make perf``), the egress beat
count plus at most one cycle for 1,514-byte frames.

Cycle budget of a frame's first slot, from the cycle its first ingress beat is accepted (0),
zonal-gateway: the intake FIFO output 1, the context read 2 (request register, RAM output
register), the assembler's window takes the first beat with the context response at 3 (key,
IV || 1 and H powers into registers), the first block leaves into the item register at 4 and the
core takes the J0 slot at 5. The first egress beat leaves EgressDelay = LA + q + L + 3 = 67
cycles after that slot ("Inline stream port", section "EgressDelay"): 72 cycles. The bound holds
for every frame only if the J0 slot is never later than cycle 5 and the egress is free when the
frame is released. With the unrolled AES at 128 bits the intake takes a protected first beat only
when its window and egress horizons, counted exactly from the beats it took, allow both ("Inline
stream port", "Microarchitecture", Ingress); this core's part is to take every inline slot in the
cycle it is offered (strict priority, its own credits, an inline entry and H-power set for every
frame the port holds: "Credits and FIFO depths") except for the one-cycle hold of a J0 slot
below. The port holds ``s_axis_tready_o`` low before such a first beat, never after it (the
requirement allows the former), and frames still follow each other without a free slot (the
64-byte stream: the next first beat is taken in the cycle the previous frame's last beat enters
the window). Validated first beats, and every first beat where no horizon is kept, are taken when
the data blocks still due for earlier frames are at most 4 (validate) or 3: the assembler's
registered bound for its window (``win_blocks_o``: up to 16 bytes one block, more two, one more
while the AAD-to-text cut is ahead) plus one per beat in the intake FIFO (``asm_blocks_i`` and the
FIFO count of ``jice_inl_intake``, both registers).

Three refinements of that count make validated frames and long frames run at the slot bound
and keep the bound for a frame behind a held one:

* A validated frame's first beat reaches the window at cycle 4, not 3: the head stage's ICV
  strip holds every beat of such a frame until the next beat is processed (the ICV may start in
  it), so the first beat goes to the assembler together with the second, and J0 enters the core
  at 6. The intake therefore accepts a validated first beat with up to 4 blocks due
  (``AdmitBlocksValidate``); the offered beat's DIR bit selects between the two registered
  comparisons, the only input that reaches ``s_axis_tready_o`` (a select after registers). With
  3 for both directions the window stood free in cycle 3 of every validated frame: one slot lost
  per frame, which was the cause of the validate stream misses (7.065 and 98.000 cycles per
  frame measured before, targets 6 and 96). Found in a cycle trace of the intake's admission
  (blocks due, DIR, ``tready``), the head stage, the window and the item port, on a copy of the
  earlier RTL with a trace module bound into ``dv/unit/inline`` (build folder only, not a
  target): in the back-to-back sweep 1,097 validated first beats waited for the limit of 3
  (refused with 4 due), and for 906 of them the item port offered nothing in the cycle before
  their J0 slot (protected first beats: 374 of 1,278, from the double count below).
* The bound counts a window that holds more than 16 bytes as two blocks and every intake beat as
  one, so the block that a partly filled window completes with the next beat is counted twice.
  When the intake FIFO holds exactly the rest of the window's frame (one last beat, the newest:
  the port waits for a first beat) and no AAD cut is ahead, ``jice_inl_intake`` counts that
  frame's blocks exactly: ceil((window bytes + DataBytes (beats - 1) + last beat bytes) / 16),
  plus one cycle when the window holds less than a block (it must take a beat before its next
  block, after an ingress pause inside the frame), from the assembler's registered byte count
  (``win_avail_o``, ``win_open_o``) and its own register of the newest last beat's bytes. For a
  validated frame the 16 bytes the ICV strip holds stand for the 16 ICV bytes among the intake
  beats, so the same sum holds. 128-bit beats only (at 64 bits a short validated frame's drain
  beat sits outside both). The exact count exceeds the bound at most by that cycle
  (``ExactBelowBound_A``): the bound itself does not count it, so a protected frame offered
  right after a frame whose source paused, with the window waiting for that frame's last beat,
  could start a cycle late under the bound alone (found by reading, not seen in a test). The
  exact count removes the extra cycle of the 1,514-byte streams (97 cycles per frame for 96
  slots before).
* A slot that waits at the core (a J0 slot held for a lent slot or the look-aside share, below)
  fills the assembler's two-entry item register, and the window gives no block in the next
  cycle: every block still due leaves one cycle later. The assembler's registered
  ``win_stall_o`` (item register full) adds that cycle to the count (unrolled AES only). Without
  it a frame accepted in that cycle started one cycle late: with the look-aside share at N = 1
  and 4, ``top_inline_share`` measured 74 cycles to the first egress beat, the frame's own held
  J0 slot and the previous frame's. The protected first-beat horizons count the wait in the
  cycle the core leaves the slot waiting (its ready, a few gates from registers), so a first
  beat offered in that cycle is already judged with it.

Lent slots under inline traffic
-------------------------------

With the overlapped slots a stream of frames offers GHASH an inline block in every cycle, so a
waiting lent GHASH slot (an IV hash, an H-power product of an install) would wait for the end of
the stream. The bound: while a lent GHASH slot waits (registered, ``lend_wait_q``), or for
``LendSoonCycles`` cycles after an install's lent AES slot (its products are due), the next
inline J0 slot is held for one cycle in which the AES can take an input, once per frame
(``j0_held_q`` of ``jice_gcm_admit``); the
free AES input cycle becomes, AES latency later, a cycle without an inline block at GHASH, and
the lent slot is taken by the q-th such cycle (argument below). Held frames are shifted whole
by one cycle, so the egress hold, which counts from the J0 slot, is not cut. Where the inline
port times its protected first beats (``inl_port_gaps`` of ``jice_gcm_core_pkg``: the unrolled
AES with 128-bit beats) the core holds no protected J0 slot for a lent GHASH slot: it raises
``inl_gap_req_o`` (the same registered condition) and the port takes each protected frame's
first beat one cycle after its window could have taken it, so the same free AES input cycle
precedes the frame's J0 slot and the frame's latency, counted from its first beat, keeps its
72 cycles; a protected frame whose first beat the port took before the request rose gives no
free cycle (nor is its J0 held), the next one does. Validated frames' J0 slots (no first-beat
bound), and every J0 slot at the other configurations (whole-frame release), are held as above. The text that follows describes the J0 item of the
formatter's look-aside jobs and the inline J0 slot alike.

The inline stream has strict priority, and an inline frame has more items than ingress beats (a
64-byte protected frame: J0, two AAD blocks, three text blocks and LEN, seven items for four
128-bit beats), so frames offered back to back can give the AES input an inline item in every
cycle for as long as they last. Without a bound the lent slots of a key install would wait for
the whole stream, and the key-load port would not answer. The bounds:

* AES (``jice_gcm_admit``): a lent AES request that loses the AES input to an inline slot
  (``lent_wait_q``) goes ahead of the next inline J0 slot, which waits until the lent slot is
  taken (one cycle with the unrolled AES); the inline port holds the slot and its ingress is
  back-pressured, so nothing is lost. The lent request therefore waits at most the rest of the
  inline frame in progress: F - 1 cycles, F the slots of the longest frame
  (ceil(A/16) + ceil(T/16) + 1: at most 1,026 for a 16,383-byte frame, 6 for the 64-byte frame
  above), plus the cycles the iterative AES has
  no free loop slot. Only a J0 is held because the inline port's egress hold counts from a
  frame's J0 item with no cycle to spare ("Inline stream port", "Latency and priority"): a gap
  between two items of a frame would delay that frame's ICV past the hold and make its egress
  pause, while a frame whose J0 waits is shifted whole. The frame behind the lent slot starts
  one cycle later (its first egress beat 73 cycles after its first ingress beat in the worst
  case); it is always a frame that follows another with no free input cycle between them, so
  it was already waiting behind the frame before it. Without a waiting lent request nothing
  changes: ``make perf`` measures 72 cycles to the first egress beat, idle and under look-aside
  saturation, as before. An assertion (``LentAesBound_A`` of ``jice_gcm_core``) counts the
  inline J0 items that enter while a lent AES request waits: at most one (that of the frame in
  progress).
* GHASH: an inline block issues ahead of a lent slot. Inline slots all carry a GHASH block, so
  the cycles without one at GHASH are those the AES input gave to something else: the J0 slot
  held once per frame while a lent GHASH slot waits, or the free cycle the inline port leaves
  before a protected frame instead (above), a lent AES slot, a look-aside item or an idle
  cycle. The inline look-ahead holds at most q - 1 blocks. While an
  offered lent slot waits, an inline block issues in every cycle, each from
  the look-ahead or arriving in that cycle, so at most q - 1 of those cycles lack an arriving
  inline block: the slot is taken no later than the q-th cycle without an inline block at
  GHASH, that is within q + 1 inline frames counted from the wait (the first hold reaches GHASH
  LA cycles later; about LA + q F cycles; in steady traffic one slot per frame). An assertion
  (``LendWaitBound_A``) counts those cycles during every wait. The lent GHASH port
  serves the formatter's IV hashes and the H-power products in round robin, so a product waits
  behind at most one IV-hash slot.

With ``INL_LA_SHARE.N`` = 0 (the reset value) look-aside items stay below the inline stream,
as the specification's strict priority asks: a look-aside job can wait for as long as the inline
port keeps the AES input busy, and so can a key install of a context that such a job read before
the install's write, since the install's drain waits for that job ("Context store", section
"Cycles from request to response").

Measured by ``top_inline_install`` (``dv/bin/run_test``, zonal-gateway, seed 61): 160 64-byte
protected frames back to back per install, inline items in 98 to 99 % of the core's input
cycles during each of eight installs of contexts that no frame uses: responses after 88 to 98
cycles (idle figure 79, bound 169 from the context store specification of that RTL), every
frame correct.
The same test on the RTL without the lent-slot wait (a copy of the tree) failed: 1,158 to 1,164
cycles, each install answered only after the 160 frames had gone. ``make perf`` (``top_perf``)
gave the same figures before and after the change: 72 cycles to the first inline egress beat
idle and under look-aside saturation (target 72), the ICV 1 cycle after the last payload beat.
On this RTL (the free cycle before a protected first beat instead of the held J0 slot, and the
context store's start hold): inline items in 93 % of the core's input cycles during each
install, responses after 89 to 95 cycles (bound 171 from the context store specification, its
write waiting up to 2 cycles for an empty C stage); ``top_perf``'s 48
inline lines are the same as before the change; ``top_inline_latency_kl``: 2 protected frames
of 600 at 73 cycles in its install case (each the frame whose J0 slot waits behind the lent
AES slot), the others at 72, where the RTL before gave 22 frames at 74 and 8 at 73.

Look-aside minimum share
------------------------

``INL_LA_SHARE.N`` (register map; ``la_share_i`` of ``jice_gcm_core``, 8 bits) bounds the time
a look-aside job takes under inline traffic. The look-aside side *waits* while a look-aside item
(with its credits) or a CMAC chained block waits at the AES input, and also while a look-aside
hash whose last item (LEN) has entered the AES has no result yet: its tail blocks are then in
the AES, the pending FIFO or the look-aside look-ahead of GHASH, which gives the multiplier to an
inline block whenever one issues (section "GHASH and the lent slots"). The core counts the
look-aside last items admitted against the look-aside hash results (``la_hash_cnt_q``, at most
one per job tag) and gives ``jice_gcm_admit`` the registered ``la_hash_wait``.

With N > 0, ``jice_gcm_admit`` counts the inline slots that enter the AES while the look-aside
side waited in the cycle before (``share_cnt_q``; the wait is registered so that
``inl_item_ready_o`` still depends on registers only). Once N slots are counted the share is due
(``share_due_q``): the next inline J0 slot waits for one cycle in which the AES can take an
input, as for a waiting lent GHASH slot (every cycle at the unrolled AES; at the iterative AES a
cycle with ``aes_ready_i``, a loop slot free: a held cycle without one would free nothing). That
cycle is the share's *grant*: a waiting look-aside item or chained block takes it, or it stays
free; a waiting lent AES slot goes first, as it always does, and the share then stays due for
the next frame. The count restarts after a grant, whenever the look-aside side takes an AES
input cycle, and when it stops waiting. Only a J0 slot is held, never a slot inside a frame:
the egress hold counts from the J0 slot and a frame that has started to leave must not pause
("Inline stream port", section "Egress"), so the share is served at the next frame boundary
(``ShareJ0Held_A``: no J0 slot enters while the share is due without its held cycle).

From a grant to the multiplier. Every inline slot carries a GHASH block in every mode (AAD, TEXT
or LEN; integrity only, confidentiality, confidentiality with an offset; J0 and the ICV ride
those slots), so an AES input cycle that no inline slot takes becomes, after the AES, a cycle
without an inline block arriving at GHASH (a *gap*): at the unrolled AES exactly LA cycles
later; the iterative AES keeps the order, so a grant removes one inline block from its output
sequence, of which at most its four loop blocks were already inside. The inline look-ahead holds
at most q - 1 blocks and issues one only when a block arrives or while it drains a complete
frame tail, so over any interval the multiplier has at least (gaps - (q - 1)) cycles without an
inline block (a gap right after a frame's LEN is issued only q - 1 cycles later, when the
look-ahead has drained that frame's tail). A lent slot takes such a cycle first; otherwise the
look-aside look-ahead issues in it whenever it can, and with its hash complete in GHASH it can
in every cycle except while it fills from the pending FIFO (at most q - 1 cycles per hash,
blocks move in without the multiplier). A complete look-aside hash with R blocks left therefore
has them issued within R + 2 (q - 1) gaps, and its result L cycles after the last issue.
``LaTailBound_A`` of ``jice_gcm_core`` checks this step by step: while a look-aside last block
is inside GHASH without its result, the look-aside stream moves (a pending-FIFO pop or a hash
result) or a lent slot is taken within 2q + L + 1 gaps.

Bound. Count time in AES input cycles (cycles in which the AES can take an input: every cycle
at the unrolled AES; at the iterative AES at most LA cycles apart). Let F be the slots of the
longest inline frame of the stream (its GHASH blocks, ceil(A/16) + ceil(T/16) + 1: 6 for a
64-byte clear frame with AAD_LEN 28, at most 1,026), and let a look-aside job, together with the
look-aside work ahead of it in the core, have I AES items (J0, AAD and TEXT blocks, LEN, the TAG
item of a decryption; for AES-CMAC its chained blocks and markers) and G GHASH blocks (AAD, TEXT
and LEN). While the look-aside side waits it gets a grant in every N + F + 1 AES input cycles
(one for the registered wait, N counted slots, at most F - 1 more slots of the frame in
progress; the grant is the next), so a waiting look-aside item enters within N + F + 1 AES input
cycles. From its first item at the core's input to its result (``jres``), the job takes at most

   (I + G + 2q + A) (N + F + 1) + LA + q + L + 1 AES input cycles,

with A = 0 at the unrolled AES (a grant reaches GHASH exactly LA cycles later) and A = 4 at the
iterative AES (its four loop blocks): I grants put its items into the AES, G + 2q + A more cover
its GHASH blocks with the look-ahead slack, and LA + q + L + 1 is the latency from the LEN item
to the result without inline traffic. Each lent slot served in the meantime (an IV hash of a
later job, an H-power product or lent AES slot of an install) adds N + F + 1. The bound assumes
what the inline path does not control: the formatter offers the items and the look-aside output
side keeps its credits (the write DMA takes output blocks and results). After the result
nothing is shared with the inline path: the look-aside tag unit, job-info FIFO and result port
and the write DMA serve look-aside jobs only, so the tag and the completion record follow as
without inline traffic.

* Zonal-gateway (unrolled, LA = 56, q = L = 4): four 64-byte encryptions with 16-byte AAD and a
  96-bit IV (I = 28, G = 24) under back-to-back 64-byte protected frames (F = 6) complete within
  60 (N + 7) + 65 cycles: 725 for N = 4, 545 for N = 1, 1,205 for N = 12.
* Body-controller (iterative, LA = 56, q = L = 2): the same jobs within 60 (N + 7) + 61 AES
  input cycles, each at most 56 cycles apart.
* Cost to the inline stream: one AES input cycle per grant, at most one per frame. The frame
  whose J0 slot is held starts one cycle later (at the iterative AES: at its next AES input
  cycle), whole (no gap between its slots): its first egress beat follows its first ingress beat
  by 73 cycles at zonal-gateway (the 72 of the requirements plus the held cycle); the frames
  behind it are admitted by the intake's count and keep their own budget (the count includes
  the cycle the held slot costs the frame before it, section "Inline slots"). A share of 1 in N
  so delays an inline frame by at most one cycle, and two held frames are at least N inline
  slots apart. A stream of back-to-back 64-byte frames then runs at 7 cycles per frame instead
  of 6 while the look-aside side waits (N <= 6: every frame gives one cycle).
* N = 0 keeps the strict priority of the requirements and changes nothing (``ShareOffNoHold_A``).

Measured: ``dv/unit/core_share`` (zonal-gateway) and ``dv/unit/core_share_bc``
(body-controller), section "look-aside under an inline stream" (the jobs above under 400 and 60
frames; each look-aside item's wait and the last result against the bound, in AES input
cycles), ``top_inline_share`` (``dv/bin/run_test``, zonal-gateway) and the INFO lines
``inline_protect_64b_aes256_la_share4_under_lookaside_*`` of ``make perf`` (``top_perf``); the
figures are in the tests' INFO and PERF lines and in ``README.md``.

H powers by reference
---------------------

A data hash needs H^1..H^q from its first block on. They are not copied per job through a FIFO:
each set is written once into a table of ``jice_gcm_hpow`` and read by GHASH in the cycle before
the hash's first block can issue.

* Look-aside: a table of ``Cfg.MaxJobs`` entries indexed by job tag. The formatter writes the
  set of a job with its tag (``hpow_job_i``) when it has the job's context response, no later
  than the job's first hash item. When a first hash block leaves the AES its tag (``item.job``)
  enters a tag FIFO (first-block tags, PendDepth + q entries: the blocks between the AES output
  and their issue are in the pending FIFO or the look-ahead). The table's read register holds
  the set of the FIFO head; it reads the next head's entry in the cycle GHASH takes the current
  set, so one-block hashes back to back find their powers at the GHASH port in every cycle.
* Inline: frames carry no job tag but come in order, so their sets go to a ring of
  InlHpowSlots entries in frame order, read in the same way (the head's set is read as soon as
  it is written; the inline port offers a frame's set with J0, long before its first block
  leaves the AES).

Why a table by job tag rather than a "same powers as the previous hash" bit: the key, and with it
H, may change on every job (the key-change target moves every job to another context), so such
a bit would leave most sets copied. The job tag is already on every item; the formatter holds a
tag from before its job's push until after its job's result, so an entry is never rewritten
before its hash has started and the table needs no credit and no ready beyond one cycle; and the
tag lets assertions follow each entry (written once while free, its first block seen once after
the write, taken once). Cost at zonal-gateway: 32 x 512 bits of register-file macros for the
look-aside table and 16 x 512 for the inline ring (its depth in "Credits and FIFO depths"),
against 10 + 12 entries of RAM and 2 x 3 x 512 flops of output stage for the two FIFOs before.

Key change. A set is the copy of H^1..H^q that the job's own context response carried: the formatter
writes it when that response arrives (the same response gives the job's key, which travels with
every AES block of the job), and the inline port writes a frame's set from the frame's start
response. The table is read by job tag and the ring in frame order, never by context, so a later
install of the same context cannot reach a job already formatted: its set stays in its entry until
its first block issues, and GHASH keeps it in the stream's power register for the whole hash. Timing
of an install against the core, in order (context store specification, "Drain after the write"): the
store writes the new key and powers; jobs and frames whose context read came before the write go on
with the old set and key, those after it read the new ones; the store waits until the results of the
former have left the core, pulses ``key_purge_i`` (the core clears its idle copies, section "Key
material") and then answers KLR_OK. Jobs from before and after the write may be in the core
together, each with its own set and key; nothing in the core is shared between them but the entries'
addresses. ``dv/unit/core`` gives every job a key and H of its own (a new random key per job) and
checks every tag against the reference model, so a set used for the wrong hash gives a wrong tag.

Each look-aside entry has a valid bit (set by the write, cleared when GHASH takes the set) and a
dirty bit (set by the take, cleared when the entry's data is zero). Taken entries are zeroed
lazily through the write port, as the inline ring's are: in a cycle without a set to write, the
lowest dirty entry is written with zero; a set written into a dirty entry replaces its old data
and drops its zeroing. The table reads only valid entries (assertion ``ReadValid_A``), so an old
set is never read while it waits for its zeroing, and the write port never refuses a set for it
(``hpow_ready_o`` is low only while the tables are zeroed after reset and while a purge zeroes
the dirty entries, assertion ``NoZeroRefusal_A``). ``dv/unit/core`` counts the refused write
cycles outside those two windows: 0 of 1,902 offered cycles at zonal-gateway and 0 of 1,173 at
body-controller; the same test on the tree before the change (every taken entry zeroed in the
next cycle with the write refused) counted 153 of 2,059 and 4 of 1,177 and failed. The test
also checks, with no purge, that every look-aside entry is zero MaxJobs cycles after the last
result. The inline ring zeroes a taken entry in the first cycle without a set to write
(``inl_hpow_ready_o`` never waits for it). After reset every entry of both tables is
zeroed, one per cycle, with both write ports refusing sets for max(MaxJobs, InlHpowSlots) cycles (a
reset under traffic would otherwise leave the sets of the lost jobs). The tables therefore hold the
sets of hashes that have not started and, until their zeroing, taken sets that are never read.
Rate: GMAC-only jobs (J0, AAD, LEN) and empty jobs (J0, LEN) back to back run at one item per
cycle, measured by ``dv/unit/core`` (section "GMAC-only and empty jobs": 2.538 cycles per job for
2.523 items per job with the lazy zeroing; 2.495 for 2.497 on the tree before it, with the
other item mix that its timing drew: about one item per cycle in both); the H-power FIFO of 10 sets allowed only
about one job per 6 cycles, as each set waited the AES latency and the look-ahead (about 60 cycles)
for its hash. In the engine such jobs run at 5.295 (empty) and 8.266 (GMAC-only, 64 bytes of AAD)
cycles per job (``make perf``, INFO), a rate set before the core (the context store answers one
formatter read per cycle, "Context store", "Formatter context reads").

Tag unit
========

Each stream's output side has its own ``jice_tag``. E(K,J0) and the hash of a job share one entry:
J0 leaving the AES pushes E(K,J0) into the next entry (its credit was taken at J0's admission) with
the job tag, and a hash from GHASH is XORed into the oldest GCM entry that has none (a ring of entry
numbers keeps the GCM entries in job order), which then holds the tag block hash XOR E(K,J0). An
AES-CMAC job's first-block marker takes the next entry in the same way with E(K,J0) = 0 and a CMAC
mark, and its MAC from the chaining unit (``mac_valid_i`` with the job tag, no ready) is written
into the CMAC entry of that job tag that has no MAC yet (a compare over the entries, which are
flops; MACs of different messages come in any order). The unit takes, per job in order, the job
info item and, unless the info is ITEM_END, the head entry's tag block, or the head entry XOR the
hash arriving in that cycle (straight from GHASH into the compare; a MAC is joined from its entry,
one cycle later). Formatter contract: a normal job sends J0 first, then AAD and TEXT items,
then LEN (``hash_last``) and, when decrypting, TAG; ``job_last`` is on LEN (encryption, GMAC) or TAG
(decryption). A job whose status is decided before the crypto (malformed, descriptor read error; no
key if the formatter sends it so) sends one ITEM_END item and has no E(K,J0) and no hash. Any other
job has both, also when its status is an error (read error on a data word, no key with the full item
sequence): ``kind != ITEM_END`` decides. Inline contract ("Inline stream port", section
"Interfaces"): AAD, TEXT and LEN slots of one frame, J0 on the first hash slot and the expected
ICV beside a validated frame's LEN (section "Inline slots"), ``tag_len`` 16, ``job_last`` on LEN,
status ST_OK; a frame with a start error sends nothing (assertions reject an inline J0, TAG or END
item, a J0 bit off the first hash slot or on TEXT, and another tag length).
(decryption). A CMAC job as the CMAC chaining unit document gives it ("Item contract"). A job
whose status is decided before the crypto (malformed, descriptor read error; no key if the
formatter sends it so) sends one ITEM_END item and has no entry. Any other job has an entry and a
hash or MAC, also when its status is an error (read error on a data word, no key with the full
item sequence): ``kind != ITEM_END`` decides. Inline contract ("Inline stream port", section
"Interfaces"): J0, AAD, TEXT, LEN and (validate) TAG items of one frame, ``tag_len`` 16,
``job_last`` on LEN (protect) or TAG (validate), status ST_OK, job tag 0; a frame with a start
error sends nothing (an assertion rejects an inline END item or another tag length).

Job check at the join. Each entry keeps the job tag of the item that took it. The join compares
it with the info item's job tag, and a LEN info must meet a GCM entry and a CMAC info a CMAC
entry (a TAG info either). A mismatch (one lost or extra item upstream would pair every later
job with the wrong entry) ends the job with ST_JOB_ERR (``8'h09``, a new completion status:
internal sequence error of the crypto core) and a zero tag, whatever the info's status, and the
entry leaves as usual; the assertion ``JoinJob_A`` also reports it. ST_CTX_ERR is not used for
this: it names an ECC error of a context word.

Tag = hash XOR E(K,J0) (block order), cut to ``tag_len`` bytes (the first bytes of the block),
returned in ``jres.tag`` in bus order (byte 0 at [7:0]) with the bytes past ``tag_len`` zero, for
encryption and GMAC jobs with status ST_OK (inline: the ICV of a protected frame). Decryption:
``diff`` = (computed XOR expected) AND mask(tag_len) over all 16 bytes, OR-reduced, in one cycle;
the time does not depend on the data or on the position of a difference. A difference gives
ST_AUTH_FAIL when the status is ST_OK; an error status from the items wins. A tag length outside SP
800-38D (4, 8, 12 to 16 bytes) gives ST_AUTH_FAIL as well, as a mask of zero bytes would pass any
tag; the scheduler rejects such descriptors as malformed, so this never happens through the ports,
and an assertion (``TagLenLegal_A``) reports a job with crypto work that carries one. A CMAC
entry takes MAC lengths of 1 to 16 bytes (NIST SP 800-38B, section 6.2, MSB_Tlen) and fails
closed on 0 or more than 16. Decryption and
error results carry a zero tag. ``detail`` and ``tag_len`` come from the info item. The result goes
through a two-entry output register (the common clock-gated ``jice_spill_reg``, never cleared: a
result
holds no key material): ``jres_valid_o`` one cycle after the join, one job per cycle, no
combinational path from ``jres_ready_i`` to the inputs. The hash enters the compare in the cycle
its last product leaves the multiplier (summed with the other lanes, not registered in GHASH) when
no earlier hash waits in an entry; the tag unit's output register is then the first register after
the multiplier's product register. A hash that is not joined at once stays in its entry, which
before held a second 128-bit FIFO per stream.

Credits and FIFO depths
=======================

The AES output cannot stall, so every FIFO it writes must have room when the item comes out.
``jice_gcm_credit`` counts, per FIFO, the free entries not yet promised: an item is admitted only
if it holds a credit for each entry it will write, the credit is taken at admission and returns
when the entry leaves its FIFO. Hence entries stored plus items in flight never exceed the
depth. The two streams have separate credits and FIFOs, so a stalled write DMA (look-aside
outputs) never stops the inline stream and a stalled inline egress never stops the look-aside
path; they share only the AES input slot and the delay FIFO, which drains at the fixed AES
latency whatever the outputs do. Assertions: a credit is taken only while one is available, never
returned above the depth, every FIFO push finds room, a hash or an output block arrives only while
its credit is out.

Every depth is a localparam of ``jice_gcm_core`` computed from ``Cfg``: the AES variant's blocks
in flight B (``jice_aes_max_in_flight``: LA = 56 for the unrolled AES-256 pipeline, 4 for the
iterative unit, whatever its latency), q, L, ``Cfg.MaxJobs``, the shortest inline frame the
buffers are sized for by rate (MinFrameItems = 5 slots: a 60-byte frame without FCS, two AAD,
two text blocks and LEN) and, with the unrolled AES, the inline frames in flight
(``inl_max_frames``).

=====================  ===========  ===========  ==============================================
Buffer                 zonal-gw.    body-ctrl.   Depth and why
=====================  ===========  ===========  ==============================================
delay (stream, item)   57, RAM      5, flops     B + 1: it holds exactly the items in the AES
                                                 (at most B) and its fill level is registered,
                                                 so the entry pushed while the oldest leaves
                                                 needs one more; it never refuses an item (an
                                                 assertion checks it), so admission does not
                                                 wait for it
output blocks (each    58, RAM      6, flops     B + 2: a TEXT item's credit is out from its
stream)                                          admission through the AES (at most B blocks
                                                 in flight) to its pop one cycle after the push
                                                 and the return one cycle later; one item per
                                                 cycle sustained with ``oblk_ready`` high
look-aside tag-unit    32, flops    8, flops     MaxJobs: one per job tag, so the credits never
entries, job infos     (info: RAM)               stop the formatter below the job-tag limit;
                                                 32 x 128 = 4,096 bits of entries stay flops
                                                 (the flow's limit is over 4,096), each with
                                                 its own clock gate
inline tag-unit        16, flops    3, flops     unrolled AES: one per frame the inline port
entries, job infos                               holds (``inl_max_frames`` of
                                                 ``jice_gcm_core_pkg``, the port's frame
                                                 credits: 16 at 128 bits); a frame holds its
                                                 entry and info only between its first ingress
                                                 beat and its last egress beat, inside its
                                                 frame credit, so no inline J0 or LEN slot
                                                 waits for one whatever the frame lengths (the
                                                 first-beat bound of "Inline stream port"
                                                 counts on it); at least the frames of five
                                                 slots that enter while one frame holds its
                                                 entry, ceil((B + q + L + 2 + 5) / 5) (15 at
                                                 zonal-gateway, 3 with the iterative AES,
                                                 which has no first-beat bound)
look-aside H-power     32 x 512,    8 x 256,     MaxJobs: indexed by job tag (see "H powers by
table                  RAM          flops        reference"), no credit
first-block tags       14 x 5 bits  10 x 3 bits  PendDepth + q: first blocks wait only in the
                                                 pending FIFO and the look-ahead
inline H-power ring    16 x 512,    3 x 256,     unrolled AES: one per frame the inline port
                       RAM          flops        holds, as the inline entries; at least the
                                                 five-slot frames from the push (one cycle
                                                 before the J0 slot) to the first block leaving
                                                 the look-ahead (B + q + 3 cycles), + 1 (14 at
                                                 zonal-gateway, 3 with the iterative AES)
GHASH pending          10           8            LendBurst + 1 + q, no credit, see below
=====================  ===========  ===========  ==============================================

"flops" in this table are flop entries each on its own clock gate (clock-gated ``jice_fifo``, the
tag
unit's entries, the pending FIFO), except the H-power tables at body-controller, which are the
flop mapping of ``jice_ram_2p`` (a write enable per word, no clock gate); "RAM" is a
``jice_ram_2p`` behind the RAM wrapper (ASAP7 register-file macros in synthesis).

Before this sizing the delay and output FIFOs held B + 4 entries (eight at body-controller, where
the iterative AES holds at most four blocks), each stream had a separate 128-bit hash FIFO beside
its E(K,J0) FIFO, and the H powers went through two RAM FIFOs with three-entry 512-bit flop
output stages. Saved at zonal-gateway: 3 + 2 + 2 delay and output entries, 44 x 128 hash-FIFO
flops and 3,072 H-power flops; at body-controller 3 + 2 + 2 entries and 11 x 128 flops.

``jice_gcm_fifo`` builds each delay, output-block and job-info FIFO of up to 16 entries and
4,096 bits as a clock-gated ``jice_fifo`` (flop entries, each on its own clock gate, output the
cycle
after the push). The FIFOs with more than 16 entries or more than 4,096 bits (``jice_ram_fifo``;
the synthesis flow refuses larger flop arrays) keep their entries in a ``jice_ram_2p`` and prefetch
them into a three-entry flop stage; an entry that finds the RAM empty bypasses it (output the
next cycle, otherwise three cycles through the RAM), so the delay FIFO head is ready at the AES
output (AES latency >= 4, checked at elaboration) and an output block leaves LA + 1 cycles after
its item entered. A job's info is needed only with its hash. Inline frames shorter than 64 bytes
(the inline port accepts down to the AAD length) are served too: with the unrolled AES the
inline entries and H-power sets cover every frame the port holds, so the port's frame credits
and the context store's frame-start rate (one per 4 cycles), not these buffers, bound their
rate; with the iterative AES the inline credits bound it.

GHASH pending FIFO (look-aside): C blocks, PendDepth = LendBurst + 1 + q entries (LendBurst = 5). A
lent slot is offered to GHASH only while C < LendBurst + 1; a slot offered and kept waiting by
inline blocks stays offered (``hold_q`` of ``jice_gcm_lend``, so the GHASH port holds valid). Bound:
take Theta = C + (blocks in the inline look-ahead, at most q - 1). A look-aside block arrives only
in a cycle without an inline arrival; in such a cycle either the look-aside head issues (C does not
grow), or an inline block issues from the look-ahead (C + 1, inline look-ahead - 1: Theta
unchanged), or a lent slot takes the multiplier. Theta therefore grows, by at most one, only in a
cycle with a lent slot, or with an inline block held while no look-aside block waits (C = 0), or
with a look-aside block into an empty FIFO; a lent slot is offered only with C below the limit, and
while it waits for inline blocks each cycle moves an inline block on and Theta does not grow. So
Theta <= LendBurst + 1 + q - 1 and C never reaches PendDepth: no admission credit is needed, which
an assertion checks on every push. A burst of up to LendBurst lent slots (an IV hash of a 64-byte IV
is 5) has priority over look-aside blocks even while items stream (C = 1); a longer burst during a
saturated look-aside stream continues at the rate of the stream's gaps (one per J0, TAG or END
item).

The formatter and the inline port push the H powers of a hash no later than its first item; an
assertion per stream counts the sets pushed against the first blocks reaching GHASH, and
``jice_gcm_hpow`` checks each look-aside entry's life by job tag.

Deadlock freedom: items of a stream are admitted in order, so the oldest job of a stream in any of
its FIFOs has all its items admitted; its tag unit can join it as soon as its hash is out, which
needs only GHASH (never blocked by an output: the look-aside stream waits for the inline one and
for lent slots only, and those never wait for anything; its H powers are in the table before its
first item). The output blocks of a later job wait
for credits only behind all items of earlier jobs of the same stream; the other stream is not
involved.

Clock gating
============

The AES and GHASH run on the core-level ``jice_clk_gate`` output (``u_clk_gate``); FIFOs,
credits, the arbiter, the lent-slot register, the H-power tables and the output sides run on
``clk_i``. ``gate_en_q`` (a register, reset 1) enables the edge at the end of the current cycle;
``key_purge_i`` (a register of the context store) opens the edge of its own cycle too, so the
gated units clear their idle registers even while the core sleeps. The core is active while an
item of either stream, ``hkey_aes`` or an offered lent slot is valid, ``inl_busy_i`` is set (the
inline port holds a frame), ``hkey_aes_soon_i`` is set (the context store took an install, whose
lent AES request follows in the next cycle), an AES slot is in flight (counter of slots in minus
slots out), the pending FIFO holds a block, or GHASH is busy (``busy_o``: a complete hash in a
look-ahead, a slot in the multiplier, a result register set). A look-ahead that holds only an
open hash keeps its blocks with the clock stopped. After IdleCycles = 4 quiet cycles the gate
closes. Wake-up: an input valid makes the core active; ``gate_en_q`` rises the next cycle, and
the inputs into the gated units (the item readies, ``hkey_aes_ready_o``, the lent-slot offer)
are held low while it is clear, so the first item waits one cycle after an idle period of at
least five cycles and never enters a stopped pipeline. The inline port raises ``inl_busy_i`` from
a frame's first ingress beat, a few cycles before its J0 item, so an inline item never waits for
the gate; likewise the context store raises ``hkey_aes_soon_i`` in the cycle it takes an
install, one cycle before its ``hkey_aes`` request, so the lent AES slot of an install never
waits for the gate (the idle install of ``top_keys_hpow`` takes the 79 cycles of "Context
store", "Cycles from request to response"; without it, 80). Assertions: no AES input or output
and no GHASH slot, H-power take or result while the gate is clear.
``test_en_i`` forces every gate open.

Inside, each wide register bank has its own ``jice_clk_gate``, opened only in a cycle it loads
(or clears on a purge), instead of an enable multiplexer:

==========================  ========================================  ==========================
Bank                        Gate enable                               Width
==========================  ========================================  ==========================
GHASH multiplier banks      first bank: any block offered, complete   per boundary, "GHASH unit"
(``jice_gf128_mul``)        hash held or lent slot offered; later     (1,980 bits at q = L = 4)
                            banks: the slot valid of the bank
GHASH lane accumulators     a product of the lane, or a purge         128, 4 per set, 2 sets
                                                                      per stream, 4 IV lanes
GHASH accumulator copies    a block offered or a complete hash held   128, per stream and IV
(``next_acc``)              per stream, a product, a purge
GHASH power registers       H powers offered, a purge                 128 q per stream
GHASH lent result           a result, a purge                         129
tag-unit entries            E(K,J0) pushed into it, its hash, its     128 per entry
                            job leaving, a purge while free
tag-unit output entries     loaded                                    the job result
lent-slot register entries  loaded, or cleared on a purge             the lent slot (263)
GHASH pending FIFO entries  the push into the entry                   130 per entry
(clock-gated ``jice_fifo``)
delay, output-block and     the push into the entry                   the item (with its stream
job-info FIFO entries                                                 bit) or the output block
(``jice_gcm_fifo``: up to                                             per entry
16 entries, 4,096 bits)
==========================  ========================================  ==========================

Every enable comes from registers or shallow logic (valid bits of registers, a FIFO head, the AES
output valid and the delay FIFO head); the multiplier's first bank takes a coarse enable because its
slot valid is the deep issue decision, and keeps the valid as an enable inside. Not gated here: the
RAM-backed FIFOs (``jice_ram_fifo`` of the common cells: the RAM has no per-bit enable, and the
three-entry output stage is a ``jice_fifo`` that writes one entry per push through its write
enable), the H-power tables in their flop mapping at body-controller (``jice_ram_2p`` of the common
cells, a write enable per word), the look-ahead's held blocks (their enables come from the issue
decision) and the keystream XOR, which is combinational between the AES output and the output-block
FIFO (no register of its own).

``idle_o`` (registered): not active, no lent request, grant or offer pending, every credit of
both streams home (all their FIFOs and tag-unit entries empty, nothing in flight), both H-power
tables without a set and no result waiting on either stream.

Key material
============

``key_purge_i`` is the context store's one-cycle pulse at the end of every zeroize and install
(contract in the context store's specification). In that cycle the core clears every holding
register that can keep key or H material and holds no valid work; a register that carries work
of a job or frame still in flight is left alone and is overwritten as that work moves on.

==========================================  ====================================================
Register                                    Cleared on ``key_purge_i``
==========================================  ====================================================
``u_aes`` (``jice_aes``)                    the idle AES stage registers and key windows
                                            (``key_purge_i`` passed on; "AES pipeline", "Key
                                            material")
``u_lend.u_entries``                        the lent-slot register entries (IV-hash block with
(``jice_spill_reg`` in                      its H power, raw-product operands of the H-power
``jice_gcm_lend``)                          unit) that are empty after the cycle
``u_hpow.u_la_table``,                      the taken look-aside entries not yet zeroed: the
``u_hpow.u_inl_table`` (``jice_gcm_hpow``)  purge gives their zeroing priority over the writes
                                            (at most MaxJobs cycles); otherwise each taken
                                            entry is zeroed in a cycle without a write, and
                                            every entry in the
                                            cycles after reset (max(MaxJobs, InlHpowSlots)
                                            cycles, the writes refused meanwhile: a reset
                                            under traffic would leave the sets of the lost
                                            jobs), so the tables hold the sets of hashes that
                                            have not started and taken sets waiting for their
                                            zeroing (never read)
``u_la_out.u_tag``, ``u_inl_out.u_tag``     every entry that holds no job (``live_q`` clear):
(``jice_tag`` entries)                      after a reset under traffic the entries of the lost
                                            jobs keep their E(K,J0); an entry is also zeroed in
                                            the cycle its job leaves, so it holds E(K,J0) and
                                            then the tag block only while its job is in flight
``u_hpow.la_rd_data``, ``inl_rd_data``      the tables' read registers: re-read from a zero
                                            entry (look-aside: the lowest entry with neither a
                                            set nor old data; inline: the last taken entry once
                                            zeroed) when no set is loaded; after
                                            reset loaded from entry 0 once it is zeroed
``u_ghash.g_stream[s].u_lookahead.hpow_q``  the stream's power register when no hash is open
``u_ghash.acc_q``, ``iv_acc_q``             the lane accumulators of every set (and the IV set)
                                            with no open hash and no product in the multiplier
``u_ghash.next_acc_data_q``,                the accumulator copies of a stream (of the IV
``next_acc_iv_q``                           hash) with no open hash
``u_ghash.res_q``                           the lent result register, unless a result loads
``u_ghash.u_mul`` banks, ``p_q``            every multiplier bank that captures no slot in
                                            that cycle (operands, partial products, product)
==========================================  ====================================================

No other register of the core holds key or H bits: the key travels only inside the AES (the
input selection is combinational); the delay, output-block, job-info and pending FIFOs hold
item data, text and lengths; the tag unit's output registers hold the results (the tag of an
encryption, zero for a decryption). Checked by ``dv/unit/core`` (a purge with nothing in flight
leaves the tag-unit entries of both streams, every entry of both H-power tables (flop mapping),
the lent-slot entries, both read registers, the GHASH power registers, lent result and product
register at zero, and so does a purge after a reset under traffic; random purges under traffic
change no result) and ``dv/unit/ghash`` (the same for every accumulator and copy). The AES
stage registers are checked by the AES unit test ("AES pipeline", section "Key material").

Ports
=====

::

  parameter jice_cfg_t Cfg
  input  test_en_i,      // forces every clock gate open
  input  key_purge_i,    // context store: end of a zeroize or install
  // look-aside (formatter)
  input  item_valid_i, output item_ready_o, input jice_item_t item_i, input jice_aes_op_t aes_op_i,
  input  hpow_valid_i, output hpow_ready_o, input [JobTagWidth-1:0] hpow_job_i,
  input  jice_hpow_t hpow_i,
  input  iv_hash_valid_i, output iv_hash_ready_o, input jice_ghlend_t iv_hash_i,
  output iv_hash_res_valid_o, output [127:0] iv_hash_res_o,
  // H-power unit (context store)
  input  hkey_aes_valid_i, output hkey_aes_ready_o, input jice_aeslend_t hkey_aes_i,
  output hkey_aes_res_valid_o, output [127:0] hkey_aes_res_o,
  input  hkey_aes_soon_i,  // the context store took an install: hkey_aes follows next cycle
  input  hkey_mul_valid_i, output hkey_mul_ready_o, input jice_ghlend_t hkey_mul_i,
  output hkey_mul_res_valid_o, output [127:0] hkey_mul_res_o,
  // look-aside outputs (write DMA)
  output oblk_valid_o, input oblk_ready_i, output jice_oblk_t oblk_o,
  output jres_valid_o, input jres_ready_i, output jice_jres_t jres_o,
  // inline stream ("Inline stream port", section "Interfaces")
  input  inl_item_valid_i, output inl_item_ready_o, input jice_item_t inl_item_i,
  input  jice_aes_op_t inl_aes_op_i,
  input  inl_hpow_valid_i, output inl_hpow_ready_o, input jice_hpow_t inl_hpow_i,
  output inl_oblk_valid_o, input inl_oblk_ready_i, output jice_oblk_t inl_oblk_o,
  output inl_res_valid_o, input inl_res_ready_i, output jice_jres_t inl_res_o,
  input  inl_busy_i,     // the inline port holds a frame: keep the clock gate open
  output idle_o

``jice_item_t`` has no power field: the items carry ``hash_first`` and ``hash_last`` and GHASH
selects the powers. The lent IV-hash slots (``iv_hash``) keep the power the formatter gives in
``lend.h``, as the IV length is known before the IV hash starts.

Latencies and throughput
========================

Zonal-gateway (LA = 56, the AES-256 pipeline; q = 4, L = 4), outputs ready, measured by the unit
test ``dv/unit/core``:

* item in -> output block valid: LA + 1 = 57 cycles (AES, then the output FIFO bypass), on both
  streams; measured 57 for every inline TEXT item while look-aside items saturate the core.
* inline LEN item taken at t -> frame result valid at t + LA + q + L = t + 64: the AES, the
  three blocks of the frame still in the look-ahead and LEN into the multiplier (q - 1 cycles),
  the multiplier (L), then the lane sum, E(K,J0) and the compare into the tag unit's output
  register (1); measured 64 for every frame of at least q hash blocks, under look-aside
  saturation. A TAG item after LEN arrives earlier than the hash. Frames of fewer hash blocks
  are faster.
* look-aside LEN item taken at t -> job result valid at t + LA + q + L + 1 = t + 65 (the pending
  FIFO adds a cycle); measured 65 with the look-aside stream alone, 65 to 92 under inline traffic
  (inline blocks go first at the multiplier). Before the look-ahead this was LA + L + 4 = 64: the
  look-ahead adds q - 1 cycles, the hash straight from the multiplier output into the tag unit
  saves two (GHASH's hash register and the hash FIFO).
* inline item wait: zero. With look-aside items offered in every cycle (so every inline item met
  a look-aside item at the AES input: about 1,000 collisions), every inline item entered the AES
  in the cycle it was offered, and so did the first item of a frame after idle periods that had
  closed the clock gate, with ``inl_busy_i`` raised three cycles ahead.
* IV hash (``iv_hash``): last block taken -> ``iv_hash_res`` L + 2 cycles (slot register,
  GHASH L + 1), longer while inline blocks take the multiplier.
* throughput: one item per cycle for the two streams together; back-to-back jobs and frames add
  no bubble (GHASH look-ahead and ping-pong accumulator sets per stream). An inline frame costs
  its GHASH blocks (section "Inline slots"): ``make perf`` measures 6.000 cycles per 64-byte
  protected frame back to back (7.000 before, when J0 took a slot of its own).

Body-controller (iterative AES): the inline priority holds at the AES input, but an item waits for
a free loop slot (the iterative AES's ``in_ready``): measured inline waits up to 52 cycles,
output block 41 to 57 cycles after its item, frame result 8 to 60 cycles after LEN while
look-aside items saturate the core (INFO lines of ``dv/unit/core_bc``).

What was run
============

With the AES-CMAC hook (CMAC chaining unit document) and the job check of the tag unit:
``dv/unit/core`` (zonal-gateway) passed with 30 % CMAC jobs in its random sections (generate
and verify, MAC lengths 1 to 16, forged MACs, read errors), every result against SP 800-38B
written in that testbench; its latency figures (57, 64, 65 cycles and zero inline waits) are
unchanged. ``dv/unit/cmac_tag`` runs the tag unit's joins and its ST_JOB_ERR cases. The earlier
runs below were made before the hook.

Unit tests (testbench and expected values from the reference model, written from this
specification): ``dv/unit/core`` (zonal-gateway), ``dv/unit/core_bc`` (body-controller) and
``dv/unit/core_macro`` (zonal-gateway with the ASAP7 register-file macro models and the ICG cell
model, ``JICE_ASAP7_MACROS`` and ``JICE_ASAP7_CELLS``), all passed. Two item streams as their
senders give them: look-aside jobs (IVs of 1 to 64 bytes through J0, AAD and text of 0 to 256 bytes,
encryption, GMAC, decryption with correct and forged tags, every tag length, read errors from any
item, no key, END items) and inline frames (20 to 600 bytes, protect and validate with forged ICVs);
H powers pushed ahead of the first hash item; random lent AES slots, raw products and IV hashes;
random gaps and priority collisions; random and long backpressure on each of the four outputs; idle
periods that close the clock gate. Checked: every output block, result and lent result against
``jice_ref_gcm``, ``jice_ref_ghash`` and ``jice_ref_gf128``; the latencies above (zonal-gateway:
zero inline waits, 57 and 64 cycles exactly, look-aside alone 65); a stalled write DMA (look-aside
outputs held for the whole section) with all inline frames completing, and a stalled inline egress
with all look-aside jobs completing; ``idle_o`` at the end; GMAC-only and empty jobs back to back
(2.530 cycles per job for 2.523 items per job at zonal-gateway; 24.864 at body-controller, where
every item takes a slot of the iterative AES loop); random key purges under traffic; the holding
registers of section "Key material" after a purge, also after a reset under traffic; all assertions
on. Two planted faults, each on a copy of the RTL, were caught by that check: the H-power tables not
zeroed after reset, and the free tag-unit entries not zeroed on a purge.

Lint (Verilator -Wall, slang with the latch check) of the engine at zonal-gateway, body-controller
and the mid-range configuration in one compile (``dv/elab/jice_elab_multi.sv``), and Yosys
``read_slang``, ``hierarchy``, ``proc``, ``check -assert`` on the core at zonal-gateway: clean. The
lint of the core at other (q, L) pairs was not rerun on this RTL.

Synthesis with the stock flow (``syn/run_synth core zgw``, zonal-gateway, slow corner, ideal clocks,
before placement, the flow's 4,096-bit memory limit unchanged): 309,836 cells, 44,327.8 um^2
(standard cells 40,372.0, macros 3,955.8: 48 register-file macros ``fakeregfile_32x46`` for the
delay FIFO, both output-block FIFOs, the look-aside job-info FIFO and both H-power tables), 46,412
flops, of which 2,463 have an enable without a clock gate (feedback multiplexer), 220 clock gates;
worst setup slack +234.7 ps at 2.0 ns, register to register and with the 30 % port delays alike
(path 1,665 ps: the delay FIFO head through the inline block valid into the GHASH issue decision,
its H-power take and the read enable of the look-aside H-power table). By submodule: AES 23,745.4
um^2, GHASH 6,578.0, look-aside tag unit 3,687.5 (32 entries of 128 flops, each on its own clock
gate), H-power tables 2,721.5, inline tag unit 1,570.2, inline job-info FIFO (12 gated flop entries)
940.4.

Body-controller (``syn/run_synth core bc``, same flow and corner): 100,013 cells, 13,449.6 um^2 (no
macros: every array is at most 4,096 bits), 17,220 flops, of which 3,566 have an enable without a
clock gate (mostly the look-aside H-power table, 8 x 256 flops of the ``jice_ram_2p`` flop mapping),
82 clock gates; worst setup slack +499.1 ps register to register (the iterative AES output into the
look-aside H-power table's read register) and +364.9 ps with port delays (an inline item input into
the iterative AES's key S-box register). By submodule: GHASH 4,699.4 um^2, H-power tables 2,168.6
(look-aside table 1,454.6), AES 1,855.1, look-aside tag unit 1,041.5, look-aside job-info FIFO
623.9.

Top level (``dv/bin/run_test``): ``top_smoke``, ``top_smoke_bc``, ``top_reset`` and
``top_keys_zeroize`` (the scan of the holding registers after zeroize) passed; ``top_perf``
(zonal-gateway, the measurements of ``make perf``) measured 0.969 output beats per cycle (target
0.92), 9.266 cycles per job with the key changing on every job (target 10), 72 cycles to the first
inline egress beat (target 72) and 1 cycle from the last payload beat to the last ICV byte (target
16), idle and under look-aside saturation: all met. Empty jobs back to back took 5.295 cycles per
job and GMAC-only jobs with 64 bytes of AAD 8.266 (INFO lines, no target; the core alone takes them
at their item rate, section "H powers by reference", so the engine's rate is set before the core).

With the lent-slot wait of the AES input, the AES order check (``AesOrder_A``), the lent-slot bounds
(``LentAesBound_A``, ``LendWaitBound_A``), the H-power take in ``GateGhash_A`` and the order checker
bound into every ``jice_ram_fifo``: ``dv/unit/core`` and ``dv/unit/core_bc`` passed (inline items
still entered in the cycle they were offered: 0 waits in both saturated sections at zonal-gateway);
``top_smoke``, ``top_reset``, ``top_inline_random`` (1,005 frames with key operations between them,
continuity checked on 396), ``top_inline_install`` and ``top_perf`` passed, the ``top_perf`` figures
unchanged to the last digit. Planted faults, each on a copy of the tree against ``dv/unit/core``:
the delay FIFO fed the look-aside item in place of an inline LEN item (``AesOrder_A`` failed, at
simulation time 5,885); in ``jice_ram_fifo`` the write pointer held when a RAM read and a RAM write
meet (``AesOrder_A`` failed at time 1,215; with ``AesOrder_A`` removed from that copy, the
``jice_ram_fifo`` order checker failed on the delay FIFO at the same time). ``make lint`` and ``make
elab``: clean. ``make synth UNIT=core`` was not rerun: the wait adds one flop and a gate on the
inline ready, the assertions are not synthesized.

Inline slots (J0 on the first hash slot, the ICV beside LEN, the inline job info at admission,
the J0 slot held once per frame for lent GHASH slots), this RTL: ``dv/unit/core`` passed with the
inline frames driven as slots (the testbench's frames keep the reference model's items and move
J0 and TAG onto the slots, as the specification maps them): zero inline waits in both saturated
sections, output block 57 and frame result 64 cycles after their items, as before; the run of the
final RTL (with the hold window after an install's lent AES slot) is listed in the inline port
specification's "What was run". Not run on this RTL: ``dv/unit/core_macro``, ``make synth
UNIT=core``; the lent GHASH hold has no unit test of its own (``top_inline_install`` is the test
whose installs need it).
