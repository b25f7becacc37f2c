=========================================
Crypto core (``rtl/core``, ``rtl/tag``)
=========================================

``jice_gcm_core`` takes two item streams, the look-aside jobs of the formatter and the inline
frames of the inline port, and turns them into output blocks and one result per job or frame on
the stream's own outputs. It holds the AES pipeline (``jice_aes``), the GHASH unit
(``jice_ghash``, doc/ghash.rst), the delay FIFO beside the AES, one output side per stream
(``jice_gcm_out``: credits, FIFOs and a tag unit ``jice_tag``), the look-aside GHASH pending
FIFO, the H-power FIFOs, the lent-slot arbitration and the clock gate of the AES and GHASH.

Modules: ``jice_gcm_core`` (the core), ``jice_gcm_out`` (output side of one stream),
``jice_gcm_credit`` (credit counter), ``jice_ram_fifo`` (RAM FIFO with a prefetched flop
output), ``jice_gcm_core_pkg`` (what does not depend on the configuration; the depths are
localparams of ``jice_gcm_core`` from its parameter ``Cfg``), ``jice_tag`` (tag unit,
``rtl/tag``). References: NIST SP 800-38D, sections 6.5 (GCTR), 7.1 and 7.2 (tag, truncation,
verification); "A Design of High-Performance AES-GCM Authenticated Encryption Hardware Core in
90 nm CMOS Process" (translated title), section on clock gating; the inline port specification
(doc/inline.rst), section "Interfaces".

Data flow
=========

::

   inl_item ---+  inline first (when its credits allow)
   hk_aes -----+--> AES input --> jice_aes (LA cycles) --+--> hk_aes_res (lent slot)
   item -------+  look-aside last      |                  | keystream
                                       +--> delay FIFO (stream, item) --> dispatch by stream
                                                                              |
        +------------------- look-aside: u_la_out -------------------+       |
        |  output-block FIFO -> oblk, E(K,J0), info, hash FIFOs,     |<------+
        |  jice_tag -> jres, credits                                 |       |
        +------------------------------------------------------------+       |
        +------------------- inline: u_inl_out ----------------------+       |
        |  output-block FIFO -> inl_oblk, E(K,J0), info, hash FIFOs, |<------+
        |  jice_tag -> inl_res, credits                              |       |
        +------------------------------------------------------------+       |
                                                                              | AAD, TEXT, LEN
      look-aside blocks -> GHASH pending FIFO --> jice_ghash (stream 0)  <----+
      inline blocks ----------------------------> jice_ghash (stream 1)
      hpow -> H-power FIFO (stream 0), inl_hpow -> inline H-power FIFO (stream 1)
      ivh, hk_mul --> round robin --> spill --> lent slots of jice_ghash
      jice_ghash hash of stream s --> hash input of the stream's output side

Each admitted item enters the AES (its counter block and key; the cipher datapath is enabled for
J0 and TEXT only, ``in_active_i``) and, in the same cycle, the delay FIFO (the item and its
stream). The AES keeps the order and has no stall, so each AES output of an item pops the delay
FIFO head; the stream bit routes the result:

=========  =====================================================================================
Item       At the AES output
=========  =====================================================================================
J0         keystream = E(K, J0) to the stream's E(K,J0) FIFO
AAD, LEN   ``data`` to GHASH (LEN has ``hash_last``): look-aside through the pending FIFO,
           inline straight into GHASH
TEXT       out = (data XOR keystream) with the bytes past ``nbytes`` zeroed; the block goes, byte
           reversed into bus order, to the stream's output-block FIFO (``last`` = ``text_last``);
           the ciphertext goes to GHASH: ``out`` when encrypting, ``data`` (masked) when
           decrypting. An item with an error status writes a zero output block.
TAG        nothing but the job info (its ``data`` is the expected tag)
END        nothing but the job info
job_last   the whole item to the stream's job info FIFO (any kind)
=========  =====================================================================================

AES input order
---------------

One item per cycle enters the AES, by priority:

1. an inline item, in the cycle it is valid, when the gate is open, the delay FIFO has room and
   the inline stream holds a credit for every entry the item will write (strict priority at
   block granularity: a look-aside job in flight is paused between two of its items, never
   drained first; an inline item without credits lets the others go, so a stalled inline egress
   never stops the look-aside path);
2. the lent AES slot ``hk_aes`` (E(K, 0^128) of a key install), marked by the AES meta bit; it
   takes no delay-FIFO entry and returns on ``hk_aes_res`` in the cycle it leaves the AES;
3. a look-aside item with its credits and a delay-FIFO entry.

``inl_item_ready_o`` depends on registers (gate, delay FIFO, AES, credit counters) and on the
kind and flags of ``inl_item_i`` (the credits it needs); ``item_ready_o`` and ``hk_aes_ready_o``
also on ``inl_item_valid_i``, a valid of another port, never on their own.

GHASH and the lent slots
------------------------

Both streams give GHASH first and last flags only; each stream's look-ahead in ``jice_ghash``
selects the tail powers. The multiplier takes an inline block first, then a lent slot, then a
look-aside block (doc/ghash.rst, "Streams and slot priority"). An inline block therefore never
waits at GHASH and the inline stream has no pending FIFO (an assertion checks that GHASH takes
every inline block in the cycle it leaves the AES). Look-aside blocks wait in the pending FIFO.
The lent GHASH sources ``ivh`` (formatter IV hash, lend id 0) and ``hk_mul`` (H-power raw
product, lend id 1) share the GHASH lend port through ``jice_rr_arb`` and a spill register; the
results return on ``ivh_res`` and ``hk_mul_res`` by id. The H powers of each data hash wait in
the stream's H-power FIFO and enter GHASH as the hash's first block leaves the look-ahead.

Tag unit
========

Each stream's output side has its own ``jice_tag``. It takes, per job in order, the job info item
and, unless the info is ITEM_END, one E(K,J0) block and one hash, all in the same cycle.
Formatter contract: a normal job sends J0 first, then AAD and TEXT items, then LEN
(``hash_last``) and, when decrypting, TAG; ``job_last`` is on LEN (encryption, GMAC) or TAG
(decryption). A job whose status is decided before the crypto (malformed, descriptor read error;
no key if the formatter sends it so) sends one ITEM_END item and has no E(K,J0) and no hash. Any
other job has both, also when its status is an error (read error on a data word, no key with the
full item sequence): ``kind != ITEM_END`` decides. Inline contract (doc/inline.rst,
"Interfaces"): J0, AAD, TEXT, LEN and (validate) TAG items of one frame, ``tag_len`` 16,
``job_last`` on LEN (protect) or TAG (validate), status ST_OK; a frame with a start error sends
nothing (an assertion rejects an inline END item or another tag length).

Tag = hash XOR E(K,J0) (block order), cut to ``tag_len`` bytes (the first bytes of the block),
returned in ``jres.tag`` in bus order (byte 0 at [7:0]) with the bytes past ``tag_len`` zero, for
encryption and GMAC jobs with status ST_OK (inline: the ICV of a protected frame). Decryption:
``diff`` = (computed XOR expected) AND mask(tag_len) over all 16 bytes, OR-reduced, in one cycle;
the time does not depend on the data or on the position of a difference. A difference gives
ST_AUTH_FAIL when the status is ST_OK; an error status from the items wins. Decryption and error
results carry a zero tag. ``detail`` and ``tag_len`` come from the info item. The result goes
through a spill register (``jice_spill_reg``): ``jres_valid_o`` one cycle after the join, one job
per cycle, no combinational path from ``jres_ready_i`` to the inputs. A hash enters the tag unit
straight from GHASH, in the cycle its last product leaves the multiplier (summed with the other
lanes, not registered in GHASH), when none waits in the stream's hash FIFO; an offered hash that
is not taken is pushed, so the tag unit sees it again unchanged; otherwise the hashes go through
the FIFO in order. The tag unit's output register is then the first register after the
multiplier's product register.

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

====================  ============  ============  ============================================
FIFO                  zonal-gw.     body-ctrl.    Depth and why
====================  ============  ============  ============================================
delay (stream, item)  60, RAM       8, flops      AES slots in flight (56 unrolled, 4 iterative)
                                                  + 4; admission needs its ``in_ready``
output blocks (each   60, RAM       8, flops      credit loop of a TEXT item: LA + 2 cycles
stream)                                           (AES, push, pop, credit return); 1 item/cycle
                                                  sustained with ``oblk_ready`` high
look-aside E(K,J0),   32 each       8 each        MaxJobs: one entry per job tag, so the
info, hash            (info: RAM)                 credits never stop the formatter below the
                                                  job-tag limit
inline E(K,J0),       12 each       3 each        frames of the shortest frame (64 bytes: six
info, hash                                        items) that enter while one frame holds its
                                                  E(K,J0) credit: ceil((in flight + q + L + 2
                                                  + 6) / 6), one item per cycle
look-aside H powers   10, RAM       3             one hash per 8 items in the AES, the pending
                                                  stage and the q - 1 look-ahead, + 2: a
                                                  64-byte job with 16 bytes of AAD (7 or 8
                                                  items) runs at 1 item per cycle
inline H powers       12, RAM       3             shortest frames (six items) from the push
                                                  (up to two cycles before J0) to the first
                                                  block leaving the look-ahead (in flight + q +
                                                  3 cycles), + 1
GHASH pending         10            8             LendBurst + 1 + q, no credit, see below
====================  ============  ============  ============================================

The FIFOs with more than 16 entries or more than 4,096 bits (``jice_ram_fifo``; the
synthesis flow refuses larger flop arrays) keep their entries in a ``jice_ram_2p`` and prefetch
them into a three-entry flop stage; an entry that finds the RAM empty bypasses it (output the
next cycle, otherwise three cycles through the RAM), so the delay FIFO head is ready at the AES
output (AES latency >= 4, checked at elaboration) and an output block leaves LA + 1 cycles after
its item entered. The H powers are needed only when their hash's first block leaves the
look-ahead, at least LA cycles after the push, and a job's info only with its hash. Inline
frames shorter than 64 bytes (the inline port accepts down to the AAD length) are served too, at
a rate the inline credits bound.

GHASH pending FIFO (look-aside): C blocks, PendDepth = LendBurst + 1 + q entries (LendBurst =
5). A lent slot is offered to GHASH only while C < LendBurst + 1; a slot offered and kept waiting
by inline blocks stays offered (``lend_hold_q``, so the GHASH port holds valid). Bound: take
Theta = C + (blocks in the inline look-ahead, at most q - 1). A look-aside block arrives only in a
cycle without an inline arrival; in such a cycle either the look-aside head issues (C does not
grow), or an inline block issues from the look-ahead (C + 1, inline look-ahead - 1: Theta
unchanged), or a lent slot takes the multiplier. Theta therefore grows, by at most one, only in a
cycle with a lent slot, or with an inline block held while no look-aside block waits (C = 0), or
with a look-aside block into an empty FIFO; a lent slot is offered only with C below the limit,
and while it waits for inline blocks each cycle moves an inline block on and Theta does not
grow. So Theta <= LendBurst + 1 + q - 1 and C never reaches
PendDepth: no admission credit is needed, which an assertion checks on every push. A burst of up
to LendBurst lent slots (an IV hash of a 64-byte IV is 5) has priority over look-aside blocks even
while items stream (C = 1); a longer burst during a saturated look-aside stream continues at the
rate of the stream's gaps (one per J0, TAG or END item).

The formatter and the inline port push the H powers of a hash no later than its first item; an
assertion per stream counts the sets pushed against the first blocks reaching GHASH.

Deadlock freedom: items of a stream are admitted in order, so the oldest job of a stream in any of
its FIFOs has all its items admitted; its tag unit can join it as soon as its hash is out, which
needs only GHASH (never blocked by an output: the look-aside stream waits for the inline one and
for lent slots only, and those never wait for anything). The output blocks of a later job wait
for credits only behind all items of earlier jobs of the same stream; the other stream is not
involved.

Clock gating
============

The AES and GHASH run on ``jice_clk_gate`` output; FIFOs, credits, the arbiter, the spill
register and the output sides run on ``clk_i`` (they have valid-driven enables). ``gate_en_q`` (a
register, reset 1) enables the edge at the end of the current cycle. The core is active while an
item of either stream, ``hk_aes`` or a granted-to-be lent slot is valid, ``inl_busy_i`` is set
(the inline port holds a frame), an AES slot is in flight (counter of slots in minus slots out),
the pending FIFO holds a block, or GHASH is busy (``busy_o``: a complete hash in a look-ahead, a
slot in the multiplier, a result register set). A look-ahead that holds only an open hash keeps its
blocks with the clock stopped. After IdleCycles = 4 quiet cycles the gate closes. Wake-up: an
input valid makes the core active; ``gate_en_q`` rises the next cycle, and the inputs into the
gated units (the item readies, ``hk_aes_ready_o``, the lent-slot grant) are held low while it is
clear, so the first item waits one cycle after an idle period of at least five cycles and never
enters a stopped pipeline. The inline port raises ``inl_busy_i`` from a frame's first ingress
beat, a few cycles before its J0 item, so an inline item never waits for the gate. Assertions: no
AES input or output and no GHASH slot or result while the gate is clear. ``test_en_i`` forces the
gate open.

``idle_o`` (registered): not active, no lent request or arbiter output pending, every credit of
both streams home (all their FIFOs empty, nothing in flight), both H-power FIFOs empty and no
result waiting on either stream.

Ports
=====

::

  parameter jice_cfg_t Cfg
  input  test_en_i,
  // look-aside (formatter)
  input  item_valid_i, output item_ready_o, input jice_item_t item_i, input jice_aes_op_t aes_op_i,
  input  hpow_valid_i, output hpow_ready_o, input jice_hpow_t hpow_i,
  input  ivh_valid_i, output ivh_ready_o, input jice_ghlend_t ivh_i,
  output ivh_res_valid_o, output [127:0] ivh_res_o,
  // H-power unit (context store)
  input  hk_aes_valid_i, output hk_aes_ready_o, input jice_aeslend_t hk_aes_i,
  output hk_aes_res_valid_o, output [127:0] hk_aes_res_o,
  input  hk_mul_valid_i, output hk_mul_ready_o, input jice_ghlend_t hk_mul_i,
  output hk_mul_res_valid_o, output [127:0] hk_mul_res_o,
  // look-aside outputs (write DMA)
  output oblk_valid_o, input oblk_ready_i, output jice_oblk_t oblk_o,
  output jres_valid_o, input jres_ready_i, output jice_jres_t jres_o,
  // inline stream (inline port, doc/inline.rst "Interfaces")
  input  inl_item_valid_i, output inl_item_ready_o, input jice_item_t inl_item_i,
  input  jice_aes_op_t inl_aes_op_i,
  input  inl_hpow_valid_i, output inl_hpow_ready_o, input jice_hpow_t inl_hpow_i,
  output inl_oblk_valid_o, input inl_oblk_ready_i, output jice_oblk_t inl_oblk_o,
  output inl_res_valid_o, input inl_res_ready_i, output jice_jres_t inl_res_o,
  input  inl_busy_i,     // the inline port holds a frame: keep the clock gate open
  output idle_o

``jice_item_t`` has no power field: the items carry ``hash_first`` and ``hash_last`` and GHASH
selects the powers. The lent IV-hash slots (``ivh``) keep the power the formatter gives in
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
* IV hash (``ivh``): last block taken -> ``ivh_res`` L + 2 cycles (spill register, GHASH L + 1),
  longer while inline blocks take the multiplier.
* throughput: one item per cycle for the two streams together; back-to-back jobs and frames add
  no bubble (GHASH look-ahead and ping-pong accumulator sets per stream).

Body-controller (iterative AES): the inline priority holds at the AES input, but an item waits for
a free loop slot (the iterative AES's ``in_ready``): measured inline waits up to 52 cycles,
output block 41 to 57 cycles after its item, frame result 8 to 60 cycles after LEN while
look-aside items saturate the core (INFO lines of ``dv/unit/core_bc``).

What was run
============

Unit tests (testbench and expected values from the reference model, written from this
specification): ``dv/unit/core`` (zonal-gateway) and ``dv/unit/core_bc`` (body-controller), both
passed. Two item streams as their senders give them: look-aside jobs (IVs of 1 to 64 bytes
through J0, AAD and text of 0 to 256 bytes, encryption, GMAC, decryption with correct and forged
tags, every tag length, read errors from any item, no key, END items) and inline frames (20 to
600 bytes, protect and validate with forged ICVs); H powers pushed ahead of the first hash item;
random lent AES slots, raw products and IV hashes; random gaps and priority collisions; random
and long backpressure on each of the four outputs; idle periods that close the clock gate.
Checked: every output block, result and lent result against ``jice_ref_gcm``,
``jice_ref_ghash`` and ``jice_ref_gf128``; the latencies above (zonal-gateway: zero inline waits,
57 and 64 cycles exactly, look-aside alone 65); a stalled write DMA (look-aside outputs held for
the whole section) with all inline frames completing, and a stalled inline egress with all
look-aside jobs completing; ``idle_o`` at the end; all assertions on. Lint (Verilator -Wall,
slang) of the core at zonal-gateway, body-controller, the mid-range test configuration and
(q, L) = (1, 1), (3, 2), (8, 8); Yosys ``read_slang``, ``hierarchy``, ``proc``,
``check -assert`` on the core at both shipped configurations: clean. Synthesis with the stock
flow (``syn/run_synth core``, zonal-gateway, slow corner, before placement): 397,000 cells,
53,716 um^2 (48 register-file macros for the delay, output-block, look-aside info and H-power
FIFOs), worst register-to-register slack 744 ps at 2.0 ns (path 1,256 ps: the delay FIFO count
through the inline admission into the AES round-1 key S-box register), 336 ps with the 30 % port
delays (the inline item's kind through its credit check into the same register).

Top level (``dv/bin/run_test``): ``top_smoke``, ``top_directed`` and ``top_smoke_bc`` passed
with the inline port wired to the core. ``top_perf`` with this core in the look-aside engine of
before the inline port was wired (the core's inline ports tied off) measured 0.954 output beats
per cycle and 9.435 cycles per job (0.954 and 9.614 with the previous core); in the whole current
engine, with the scheduler's refill rule final, ``make perf`` measured 0.938 output beats per
cycle and 9.121 cycles per job, and 72 cycles to the first inline egress beat once the inline
port's hold followed the frame result latency LA + q + L (73 before).
