=====================================
GHASH unit (``rtl/ghash``)
=====================================

The GHASH unit computes the data hash of every job and the lent products of the formatter (IV
hashes) and of the H-power unit (raw products) on one pipelined GF(2^128) multiplier. It has two
modules and a package:

* ``jice_gf128_mul``: the Karatsuba-Ofman multiplier, reduced by x^128 + x^7 + x^2 + x + 1,
  ``MulStages`` (L) pipeline stages.
* ``jice_ghash``: the q-lane GHASH in the modified Horner form, with the lane accumulators, the
  slot selection (lent slots first) and the result registers.
* ``jice_ghash_pkg``: the register table of the multiplier and the slot kinds.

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
without a shorter stage. Measured on ``jice_ghash`` (same Yosys mapping, deepest register input):
zonal-gateway (q = 4, L = 4) 9 levels, body-controller (q = 2, L = 2) 13 and 16 levels.
Synthesis with the stock flow (``syn/run_synth ghash``, slow corner, before placement):
zonal-gateway 39,000 cells, 5,365 um^2, worst register-to-register slack 1,417 ps at 2.0 ns
(path 583 ps); body-controller 29,700 cells, 4,037 um^2, slack 1,143 ps (path 857 ps).

Every data register is enabled by the valid bit of the slot it captures; only the valid bits are
reset. Latency: L cycles from the operands to the product, one product per cycle, no stall.

q-lane GHASH
============

Block i of a hash (counting from 0) belongs to lane i mod q and is multiplied by H^pow, where
``pow`` = min(q, blocks left including itself) is given by the sender with the block. Lane j
keeps acc_j = (acc_j + block) x H^pow; the hash is the sum of the lane accumulators after the
last block. For n = pq + r blocks every block but the last q is multiplied by H^q and the tail
closes with H^q'..H (q' = min(q, n)), which is the sum of A_k H^(n+1-k) of NIST SP 800-38D: no
block count is needed before the end, only the number of blocks left once fewer than q remain.

The lanes are time slots of one multiplier. A lane's next block enters at least q slots after its
previous one (the q - 1 other lanes' blocks are in between), so with L <= q the product is
back in time. ``JICE_STATIC_ASSERT`` rejects MulStages > Lanes. With L < q the product has been
written to the lane accumulator; with L = q it leaves the multiplier in the very cycle the lane's
next block enters and is forwarded to the operand. A lane's first block of a hash ("wrap" clear)
starts from zero instead of the accumulator, so no accumulator is ever cleared.

Operand path: the accumulator the next block will use is read one cycle ahead into a register
(``next_acc_*``, including a product written in that cycle), and the forwarding select is also
registered one cycle ahead, so the operand XOR starts at registers. An assertion checks the
look-ahead register against the accumulator it copies.

Timing, q = 4, L = 4, a hash of six blocks A1..A6 entering back to back (cycle 0 = A1 taken)::

  cycle        0    1    2    3    4    5    6    7    8    9    10
  block in     A1   A2   A3   A4   A5   A6   B1
  lane         0    1    2    3    0    1    0
  pow          4    4    4    3    2    1
  product out                      A1   A2   A3   A4   A5   A6
  forwarded                        A1   A2
  acc write                        l0   l1   l2   l3   l0
  hash_o                                                         X

A1's product leaves in cycle 4, the cycle A5 (lane 0) enters, and is forwarded into A5's
operand (and written to lane 0); A2 likewise into A6. A6 is the last block: its product leaves
in cycle 9 and is summed with the other lanes that hold a product of this hash (0, 2, 3; the
lanes are carried with the slot), and the hash is valid in cycle 10 = 5 + L + 1. The next hash
B (B1 in cycle 6) uses the other set. The sum is A1 H^6 + A2 H^5 + A3 H^4 + A4 H^3 + A5 H^2 + A6 H.

Latency: ``hash_valid_o`` L + 1 cycles after the last block was taken; the same for a raw
product or an IV hash on ``lend_res_valid_o``.

Accumulator sets
----------------

Data hashes alternate between two accumulator sets (ping-pong, as the architecture specifies): the
set toggles after each last block, so a hash may start in the cycle after the previous hash's
last block while that hash's products still drain. Lent IV hashes have a third set. The lanes a
last product is summed with, and the set, travel with the slot through the pipeline, so a hash's
combination depends on nothing the next hash can change. Because products leave in entry order
and a hash is combined in the cycle its last product leaves, a set is written by the next hash
only after the combination (the IV set relies on exactly this with one set; the data sets would
too). The H powers of a data hash are taken from ``hpow_i`` with its first block (used directly
by that block) and held in a register for its later blocks.

Short hashes
------------

A hash of n < q blocks uses lanes 0..n-1 with powers n, n-1, .., 1 and is combined over those
lanes only. There is no stall for any hash length, including one-block hashes back to back:
every block enters in the cycle it is offered unless a lent slot takes the multiplier or a first
block waits for its H powers. Simulated: 314 hashes of 1 to 33 blocks (2,591 blocks) back to back
at q = 4, L = 4: the last hash leaves 2,591 + L + 1 cycles after the first block (no bubble).

Lent slots
==========

``lend_ready_o`` is always 1 and a lent slot takes the multiplier in the cycle it is valid;
``blk_ready_o`` is low in that cycle. ``lend_i.raw`` = 1: the slot returns ``lend_i.x`` x
``lend_i.h`` on ``lend_res_o``. ``raw`` = 0: the slot is a block of an IV hash, with the power
H^min(q, blocks left) given by the sender in ``lend_i.h`` and ``first``/``last`` flags; the
blocks use the IV lanes (lane = block index mod q) and the last returns the IV hash. Each result
carries the ``lend_id_i`` of its slot (of the last block for an IV hash). Results leave in slot
order; a raw product and an IV hash never leave in the same cycle (one slot per cycle).

Handshakes and assertions
=========================

``blk``, ``hpow`` and ``lend`` are valid/ready; ``blk_ready_o`` is low for a first block until
``hpow_valid_i``; ``hpow_ready_o`` is high exactly when a first block is taken. Assertions: payload
stable while waiting; pow in 1..q, pow = 1 exactly on the last block (q > 1), tail powers counting
down by one; first/last framing of data and IV hashes; a lane's previous product has left (or
leaves now and is forwarded) before its next block enters; the look-ahead registers equal what
they copy; the slot pipeline valid equals the multiplier valid. Parameters: 1 <= Lanes <= 8,
Lanes <= GhashLanes (the port types), 1 <= MulStages <= 8, MulStages <= Lanes.

What was run
============

Throwaway smoke checks run during design (not project tests; expected values from a Python
implementation of NIST SP 800-38D Algorithm 1, never from the RTL): the multiplier against 2,000
products for every L from 1 to 8; ``jice_ghash`` for (q, L) = (1, 1), (2, 1), (2, 2), (3, 1),
(3, 2), (3, 3), (4, 1..4), (5, 3), (5, 5), (6, 4), (7, 6), (8, 1), (8, 3), (8, 8) with random
gaps, random lent raw and IV slots and late H powers, checking values, order and latency, among
them the GCM specification's test case 2 (GHASH = f38cbb1ad69223dcc3457ae5b6b0f885). Lint
(Verilator -Wall, slang) and Yosys ``check -assert`` on both configurations. The unit testbench
is written separately from this specification.
