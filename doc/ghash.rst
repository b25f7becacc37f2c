=====================================
GHASH unit (``rtl/ghash``)
=====================================

The GHASH unit computes the data hashes of the two item streams of the crypto core (look-aside
jobs and inline frames) and the lent products of the formatter (IV hashes) and of the H-power
unit (raw products) on one pipelined GF(2^128) multiplier. It has three modules and a package:

* ``jice_gf128_mul``: the Karatsuba-Ofman multiplier, reduced by x^128 + x^7 + x^2 + x + 1,
  ``MulStages`` (L) pipeline stages (its own parameter, set by ``jice_ghash``).
* ``jice_ghash_lookahead``: the tail-power look-ahead of one data stream: it holds q - 1 blocks
  and selects the power of each block, so that the senders give first and last flags only.
* ``jice_ghash``: the q-lane GHASH in the modified Horner form: a look-ahead per stream, the slot
  selection (inline block, lent slot, look-aside block), the lane accumulators and the result
  registers. Parameter ``Cfg``: q = ``Cfg.GhashLanes``, L = ``Cfg.GhashMulStages``.
* ``jice_ghash_pkg``: the register table of the multiplier, the slot kinds, the stream indices
  and the data block record.

References: NIST SP 800-38D, section 6.3 (multiplication, bit order) and 6.4 (GHASH);
"High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications", section on the modified
parallel GHASH block (the q-lane form without a block count in advance); "A Design of
High-Performance AES-GCM Authenticated Encryption Hardware Core in 90 nm CMOS Process"
(translated title), section on the high-performance GHASH (Karatsuba-Ofman multiplier).

Bit order
=========

A block is in block order (byte 0 at bits [127:120]). NIST SP 800-38D numbers the bits of a
block from the left: bit 0, the coefficient of x^0, is the leftmost bit, which is bit 127 of the
vector. ``jice_gf128_mul`` reverses both operands into polynomial order (bit i = coefficient of
x^i), multiplies and reduces there, and reverses the product back. The reversals are wiring.

Multiplier decomposition
========================

The 128 x 128 carry-less product is split recursively four times (128, 64, 32, 16, 8 bits). At
each level an operand pair (a, b) of width W gives three pairs of width W/2: the low halves, the
high halves and the sums of the halves (one XOR). After four levels there are 3^4 = 81 pairs of 8
bits; each is multiplied by schoolbook (64 ANDs and a XOR tree, a 15-bit product). The products
are then combined level by level: with p0 = lo x lo, p2 = hi x hi, p1 = (lo + hi) x (lo + hi),

  product = p0 + (p1 + p0 + p2) x^(W/2) + p2 x^W,

until the 255-bit product remains. The reduction folds bits 128..254 twice with
x^128 = x^7 + x^2 + x + 1 (at most eight terms per result bit). The product register is always
the last register. Size: about 5,300 AND/NAND and 8,300 XOR/XNOR two-input gates for the bare
multiplier (Yosys generic gate mapping).

Register placement per L
------------------------

The pipeline registers sit at boundaries between these steps. Boundary names and register widths:

============  ===============================================  =================
Boundary      Holds                                            Register bits
============  ===============================================  =================
IN            the selected operands                            256
E1 .. E4      operand pairs of level 1..4 (3 x 64 .. 81 x 8)   384, 576, 864, 1296
LEAF          81 leaf products of 15 bits                      1215
C27           27 combined products of 31 bits                  837
C9            9 products of 63 bits                            567
C3            3 products of 127 bits                           381
C1            the 255-bit product                              255
(product)     the reduced product, always present              128
============  ===============================================  =================

Logic depth of each step in two-input gate levels, measured with Yosys (ABC mapping to generic
two-input gates) on a build with every boundary registered: expansion level 1 each, leaves 5,
combination 2 per level, reduction 3. The operand selection of ``jice_ghash`` in front of the
multiplier (H-power select, lent/data select, accumulator XOR) adds about 9 levels to the first
stage. The table ``jice_gf128_cuts`` was chosen with these figures: the smallest deepest stage,
then the smallest spread between stages, then the fewest register bits.

=====  ==================================  ==========================  ============
L      Registers (besides the product)     Stage depths (gate levels)  Register bits
=====  ==================================  ==========================  ============
1      none                                29                          128
2      E4                                  13, 16                      1,424
3      E1, C27                             10, 10, 9                   1,349
4      IN, LEAF, C3                        9, 9, 6, 5                  1,980
5      IN, E4, C27, C3                     9, 4, 7, 4, 5               2,898
6      IN, E3, LEAF, C9, C1                9, 3, 6, 4, 4, 3            3,285
7      IN, E2, C27, C9, C3, C1             9, 2, 9, 2, 2, 2, 3         3,000
8      IN, E2, LEAF, C27, C9, C3, C1       9, 2, 7, 2, 2, 2, 2, 3      4,215
=====  ==================================  ==========================  ============

From L = 4 on, the operand selection alone (IN) bounds the first stage; larger L add latency
without a shorter stage. Measured on ``jice_ghash`` before the look-ahead and the inline stream
(same Yosys mapping, deepest register input): zonal-gateway (q = 4, L = 4) 9 levels,
body-controller (q = 2, L = 2) 13 and 16 levels; synthesis with the stock flow (``syn/run_synth
ghash``, slow corner, before placement): zonal-gateway 39,000 cells, 5,365 um^2, worst
register-to-register slack 1,417 ps at 2.0 ns (path 583 ps); body-controller 29,700 cells,
4,037 um^2, slack 1,143 ps (path 857 ps). With the look-ahead, the operand selection also holds
the head select (held block or input), the power decode from the held last flags, the H-power
select by power and the stream select. Measured on ``jice_ghash`` as it is now (same Yosys
mapping, longest path between registers and ports): zonal-gateway 18 levels, body-controller 17,
the deepest path from the inline look-ahead's count through the issue decision and the lane
counter into the forwarding select. Synthesis with the stock flow (``syn/run_synth ghash``, slow
corner, before placement): zonal-gateway 59,000 cells, 7,331 um^2 (6,934 flops: each stream has
two accumulator sets, a look-ahead of q - 1 blocks and an H-power register), worst
register-to-register slack 1,035 ps at 2.0 ns (path 965 ps, from the inline look-ahead's count
to a look-aside look-ahead entry), 283 ps with the 30 % port delays (the look-aside block input
to its ready, a path that starts and ends at registers inside the crypto core); body-controller
39,900 cells, 4,973 um^2, slack 999 ps (path 1,001 ps), 337 ps with the port delays.

With the clock gates of section "Clock gates and key purge" (the current RTL, ``syn/run_synth
ghash zgw``, slow corner, 2.0 ns, before placement): zonal-gateway 51,207 cells, 6,630.4 um^2
(75.8 kGE), 6,937 flops, 36 ICG cells, 60 flops with an enable and no ICG (the slot metadata
beside the multiplier, 48, and 12 control flops: fill counts, wrap and open flags; every wide
bank is gated), no latch; worst
register-to-register slack 977.5 ps (from the inline look-ahead's count to a look-aside
look-ahead entry), 173.6 ps with the 30 % port delays (the inline block input to the look-aside
ready, a path that starts and ends at registers inside the crypto core). Body-controller
(``syn/run_synth ghash bc``): 35,881 cells, 4,664.1 um^2 (53.3 kGE), 4,030 flops, 20 ICG cells,
28 flops with an enable and no ICG, no latch; slack 1,013.7 ps register to register, 334.0 ps
with the port delays.

Every register bank of the multiplier runs on its own ``jice_clk_gate`` and has no enable
multiplexer: the first bank on ``in_gate_i``, a coarse enable from ``jice_ghash`` (a block offered
on either stream, a complete hash held or a lent slot offered; the slot valid itself is the deep
issue decision, which stays off the gate enable), the later banks on the valid of the slot they
capture. A bank whose gate opens without a slot loads zero (its D input is the slot valid AND
the next value); the pipeline never stalls and the valid travels beside the banks, so no later
stage reads it. Only the valid bits are reset. ``purge_i`` opens every gate, so every bank that
captures no slot in that cycle takes zero. Latency: L cycles from the operands to the product,
one product per cycle, no stall.

q-lane GHASH
============

Block i of a hash (counting from 0) belongs to lane i mod q and is multiplied by H^pow, where
``pow`` = min(q, blocks left including itself). Lane j keeps acc_j = (acc_j + block) x H^pow;
the hash is the sum of the lane accumulators after the last block. For n = pq + r blocks every
block but the last q is multiplied by H^q and the tail closes with H^q'..H (q' = min(q, n)),
which is the sum of A_k H^(n+1-k) of NIST SP 800-38D. No block count is needed in advance: the
look-ahead below finds the tail itself.

The lanes are time slots of one multiplier. A lane's next block enters at least q slots after its
previous one (the q - 1 other lanes' blocks of the same hash are in between, and blocks of the
other stream or lent slots only add slots), so with L <= q the product is back in time.
``JICE_STATIC_ASSERT`` rejects ``Cfg.GhashMulStages`` > ``Cfg.GhashLanes``. With L < q the
product has been written to the lane accumulator; with L = q it may leave the multiplier in the
very cycle the lane's next block enters and is forwarded to the operand. A lane's first block of a
hash ("wrap" clear) starts from zero instead of the accumulator, so no accumulator is ever
cleared.

Operand path: the accumulator the next block of each stream will use is read one cycle ahead into
a register (``next_acc_data_q`` per stream, ``next_acc_iv_q``, including a product written in
that cycle), and the forwarding selects are registered one cycle ahead too, so the operand XOR
starts at registers. Assertions check the look-ahead registers against the accumulators they
copy.

Tail-power look-ahead
---------------------

Each stream's ``jice_ghash_lookahead`` holds up to q - 1 blocks in a shift register (the oldest
at entry 0). The head is the oldest held block, or the input block itself when none is held.
The head can issue to the multiplier when

* its hash is complete: its last block is held, or is the input block while no held block is a
  last one; its power is the number of blocks from the head to that last block (at most q);
* or q - 1 blocks are held and an input block is offered (all of the head's hash, as no held
  block is a last one): the head takes H^q.

A first block also needs the stream's H powers (``hpow_valid_i``); it takes them as it issues and
keeps them in a register for the later blocks of its hash. A block is held whenever it cannot
issue and a slot is free; the input is ready while fewer than q - 1 blocks are held or the head
issues (the shift frees an entry), so a stream whose head is granted whenever it can issue never
sees ready low, for any hash length and with hashes back to back. At q = 1 nothing is held and
every block issues from the input with H.

Timing, q = 4, L = 4, one stream, a hash of six blocks A1..A6 entering back to back, then B
(cycle 0 = A1 taken)::

  cycle        0    1    2    3    4    5    6    7    8    9    10   11   12   13
  block in     A1   A2   A3   A4   A5   A6   B1   B2   B3   B4
  held after   1    2    3    3    3    3    3    3    3    3
  issued                      A1   A2   A3   A4   A5   A6   B1
  pow                         4    4    4    3    2    1    4
  lane                        0    1    2    3    0    1    0
  product out                                     A1   A2   A3   A4   A5   A6
  forwarded                                       A1   A2
  hash_o                                                                   X

A1 leaves the look-ahead in cycle 3, when A4 is offered (three later blocks); A3 in cycle 5 with
A6, the last, at the input. A4..A6 issue in cycles 6..8 with H^3..H^1 while B fills the
look-ahead. A1's product leaves in cycle 7, the cycle A5 (lane 0) enters, and is forwarded into
A5's operand; A2 likewise into A6. A6's product leaves in cycle 12 and is summed with lanes 0, 2
and 3 (carried with the slot): ``hash_o`` is valid in that cycle, from the product register
through the lane sum, and its consumer registers it (the tag unit, together with E(K, J0)). The
sum is A1 H^6 + A2 H^5 + A3 H^4 + A4 H^3 + A5 H^2 + A6 H.

Latency: with the multiplier free for the stream, the last block of an n-block hash issues
min(q, n) - 1 cycles after it was taken (the blocks of its hash still held go first) and the
hash is valid L cycles later: **tail latency min(q, n) + L - 1 cycles** from the last block taken
to ``hash_valid_o`` (7 at zonal-gateway and 3 at body-controller for n >= q), when the
look-ahead holds no earlier hash; a hash right behind a short one waits for that one's blocks
(measured on the inline stream with hashes of 1 to 40 blocks, interleaved with look-aside and
lent traffic: 4 to 8 cycles at q = L = 4, 2 to 6 at q = L = 2). A lent result is valid L + 1
cycles after its slot (registered).

Streams and slot priority
-------------------------

The unit has two data streams, index 0 look-aside (``StreamLookaside``) and index 1 inline
(``StreamInline``), each with its own block and H-power ports, look-ahead, lane state and two
accumulator sets, and one lent port. One slot enters the multiplier per cycle, in this order:

1. an inline block that can issue: it never waits, so the inline stream needs no buffer in front
   of GHASH and its hash latency is fixed;
2. a lent slot (``lend_ready_o`` is low only while an inline block issues);
3. a look-aside block that can issue; its input waits while its look-ahead is full and a
   higher-priority slot takes the multiplier.

Accumulator sets
----------------

Each stream alternates between two accumulator sets (ping-pong, as the architecture specifies):
the set toggles after each last block of the stream, so a hash may start in the cycle after the
previous hash's last block while that hash's products still drain. Lent IV hashes have a fifth
set. The stream, the lanes a last product is summed with and the set travel with the slot through
the pipeline, so a hash's combination depends on nothing a later hash can change. Because
products leave in entry order and a hash is combined in the cycle its last product leaves, a set
is written by the stream's next-but-one hash only after the combination (the IV set relies on
exactly this with one set). Hashes of the two streams leave on ``hash_valid_o[s]`` with one shared
``hash_o`` (one product per cycle, so at most one hash per cycle).

Short hashes
------------

A hash of n < q blocks uses lanes 0..n-1 with powers n, n-1, .., 1 and is combined over those
lanes only; its blocks issue once its last block is offered. One-block hashes back to back issue
from the input in the cycle they are offered (nothing held).

Clock gates and key purge
-------------------------

Besides the multiplier banks, every wide register of ``jice_ghash`` has its own clock gate and
no enable multiplexer, opened by its load condition:

* each lane accumulator (16 data and 4 IV lanes at q = 4) by a product of its lane;
* each accumulator copy (``next_acc_data_q`` per stream, ``next_acc_iv_q``) by a coarse enable (a
  block offered or a complete hash held on the stream, a product of the stream, a lent slot
  offered). With the gate open and no block taken or product written, the next value is the
  accumulator the copy already mirrors (same set and lane), so the copy needs no hold path;
* each look-ahead's power register (``hpow_q``) by the take of a hash's powers (the first block
  issues) or a purge: it must keep the powers of the open hash while the next hash's powers
  wait at the port, so its gate has no coarse superset;
* each look-ahead entry (q - 1 per stream, 130 bits) by its write (shift or input);
* the lent result register by a result or a purge.

Every gate but those of the look-ahead entries also opens on ``purge_i`` (below). Narrow control
(valid bits, slot metadata, lane counters, fill counts) stays on ``clk_i``. At zonal-gateway (q = L
= 4) the unit has 36 gates: 4 multiplier banks (IN, LEAF, C3 and the product), 20 lane accumulators,
3 accumulator copies, 2 power registers, 6 look-ahead entries and the lent result register; at
body-controller (q = L = 2) 2 + 10 + 3 + 2 + 2 + 1 = 20.

``test_en_i`` forces every gate open (scan). It is not a functional mode: a register whose gate
opens without a load takes its zero or next value, so the accumulators, the look-ahead entries
and the power registers do not keep their contents, and hashes computed with ``test_en_i`` high
are wrong. (The AES pipeline, which never holds a value across cycles, is unaffected.)

``purge_i`` (the core's ``key_purge_i``) clears in its cycle what holds H material without work:
the power register of a stream without an open hash (first block issued, last not yet), the
accumulator copies of such a stream (and of the IV hash), the lane accumulators of every set
with no open hash and no product of the set in the multiplier (a set is read by no later slot
before that slot's hash writes it), the lent result register unless a result loads, and the
idle multiplier banks. A set or register in use by a hash in flight is left alone, so a purge
changes no result.

Lent slots
==========

A lent slot takes the multiplier in the cycle it is valid unless an inline block issues.
``lend_i.raw`` = 1: the slot returns ``lend_i.x`` x ``lend_i.h`` on ``lend_res_o``. ``raw`` = 0:
the slot is a block of an IV hash, with the power H^min(q, blocks left) given by the sender in
``lend_i.h`` (the IV length is known before the IV hash starts, so the formatter keeps this
selection) and ``first``/``last`` flags; the blocks use the IV lanes (lane = block index mod q)
and the last returns the IV hash. Each result carries the ``lend_id_i`` of its slot (of the last
block for an IV hash). Results leave in slot order; a raw product and an IV hash never leave in
the same cycle (one slot per cycle).

Ports
=====

::

  parameter jice_cfg_t Cfg                 // q = Cfg.GhashLanes, L = Cfg.GhashMulStages
  input  test_en_i,                        // forces the clock gates open
  input  purge_i,                          // key purge: clear H material without work
  input  [1:0] blk_valid_i, output [1:0] blk_ready_o, input jice_ghash_blk_t blk_i [2],
                                            // {data (block order), first, last} per stream
  input  [1:0] hpow_valid_i, output [1:0] hpow_ready_o, input jice_hpow_t hpow_i [2],
  input  lend_valid_i, output lend_ready_o, input jice_ghlend_t lend_i, input lend_id_i,
  output [1:0] hash_valid_o, output [127:0] hash_o,   // data hashes, in order per stream, in the
                                                      // cycle the last product leaves
  output lend_res_valid_o, output [127:0] lend_res_o, output lend_res_id_o,
  output busy_o  // a complete hash in a look-ahead, a slot in the multiplier or a result set

Handshakes and assertions
=========================

``blk``, ``hpow`` and ``lend`` are valid/ready; ``hpow_ready_o[s]`` is high exactly when a first
block of stream s issues. ``hash_valid_o`` and ``lend_res_valid_o`` are one-cycle pulses without
ready. ``busy_o`` keeps the crypto core's clock gate open; a look-ahead holding only an open hash
keeps its blocks with the clock stopped. Assertions: payload stable while waiting on every port;
first/last framing of each stream (at the input and at the issue) and of IV hashes; issued powers
in 1..q, 1 exactly on the last block (q > 1), counting down by one in the tail, H^q only with q - 1
blocks held and an input offered; at most one slot per cycle; an inline block never waits and a
lent slot goes before a look-aside block; at most one result per cycle; a lane's previous product
has left (or leaves now and is forwarded) before its next block enters; the look-ahead registers
equal what they copy; the slot pipeline valid equals the multiplier valid. Elaboration checks,
each message naming the field: 1 <= ``Cfg.GhashLanes`` <= 8, 1 <= ``Cfg.GhashMulStages`` <= 8,
``Cfg.GhashMulStages`` <= ``Cfg.GhashLanes``.

What was run
============

Unit tests (the testbench computes its expected values from the reference model, the sequential
GHASH of NIST SP 800-38D and the bit-serial product, never from the RTL): ``dv/unit/ghash``
(zonal-gateway, q = 4, L = 4), ``ghash_bc`` (q = 2, L = 2) and ``ghash_mid`` (mid-range test
configuration, q = 2, L = 1: the path without forwarding); ``ghash_badparam`` builds with
``Cfg.GhashMulStages`` = ``Cfg.GhashLanes`` + 1 and passes only if the build stops with the L > q
message. The testbench drives both streams with first and last flags only, alone and interleaved
block by block, with every length residue mod q, back-to-back hashes of 1 to 3q + 2 blocks,
one-block hashes, random gaps, late H powers and random lent raw and IV slots; it checks every hash
and lent result, and the cycle of each against the schedule it computes from the rules above (a
block can leave once q - 1 later blocks of its hash or its last block and, for a first block, its H
powers have been offered; inline first, then lent slots, then look-aside; hash L cycles after its
last block left; lent result L + 1 cycles after its slot), and that a stream alone and the inline
stream never see ready low where the rules allow none. A last section drives random key purge pulses
(3 % of the cycles) under random traffic, with every result still checked; then a few hashes without
purges and, with the unit idle and their values still in its registers, two edges with ``test_en_i``
set, after which every power register, accumulator, accumulator copy, the lent result and the
product register must be zero (each gate is reached by ``test_en_i``); then more random traffic and
one purge with nothing in flight, after which the same registers must be zero again (both checks
fail if no register held a value before). ``ghash_asap7`` (zonal-gateway) builds the unit with
``JICE_ASAP7_CELLS``, every gate on the platform's ICG cell model, and also checks the count of ICG
cells against this section (36). The five tests passed on the current RTL (``dv/bin/run_test
dv/unit/ghash``, ``ghash_bc``, ``ghash_mid``, ``ghash_asap7``, ``ghash_badparam``). A copy of the
look-ahead whose power register ignores the purge (``build/`` only) failed ``ghash_mid`` at the idle
purge check. Before the clock gates and the purge, the same testbench was also built, outside the
suite, for (q, L) = (1, 1), (2, 1), (3, 1), (3, 2), (3, 3), (4, 2), (5, 3), (5, 5), (6, 4), (7, 6),
(8, 1), (8, 3) and (8, 8): all passed; that sweep has not been repeated on the gated RTL. Deliberate
errors planted on a copy: lent slots before inline blocks was caught by the priority assertion and,
with the assertion removed, by the lent-result checks; a wrong tail power by the power assertion;
the expected hash cycle moved by one in the testbench by the timing check (it runs).

Lint of ``jice_ghash`` alone on the current RTL: Verilator ``-Wall`` and slang with
``-Werror=inferred-latch`` at zonal-gateway, body-controller and the mid-range configuration,
clean; Yosys ``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert`` on ``jice_ghash``
in the same three configurations, clean; ``make lint-verilator lint-slang`` (whole engine), clean.
