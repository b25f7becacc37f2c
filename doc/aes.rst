=====================================
AES pipeline (``rtl/aes``)
=====================================

``jice_aes`` computes the forward cipher ``out_block_o = E(key, ctr)`` for AES-128, -192 and -256
(FIPS 197, "Advanced Encryption Standard (AES)"). GCM needs only the forward direction. Every
block carries its own key and key size, and the key schedule runs beside the data, so the key
and the key size may change on every cycle. The unit follows the four-stages-per-round
pipeline with a three-stage composite-field S-box of "A Design of High-Performance AES-GCM
Authenticated Encryption Hardware Core in 90 nm CMOS Process" (section 2.1) and the
loop-free key expansion beside the cipher of "High-Throughput GCM VLSI Architecture for IEEE
802.1ae Applications" (section on the KeyExp module).

Files
=====

=====================  ==========================================================================
File                   Content
=====================  ==========================================================================
jice_aes_pkg.sv        GF(2^4) and GF((2^4)^2) arithmetic, isomorphism matrices, S-box stage
                       functions, ShiftRows, MixColumns, key step, round-control table, latency
                       functions ``jice_aes_latency``, ``jice_aes_max_in_flight``
jice_aes_round.sv      one round in four register stages with its key step
jice_aes_unrolled.sv   Nmax rounds in a row (zonal-gateway)
jice_aes_iter.sv       one round unit with four blocks interleaved (body-controller)
jice_aes.sv            top: parameter checks, input assertions, generate on ``Cfg.AesUnrolled``
=====================  ==========================================================================

Interface
=========

Ports as in the architecture specification, section "Unit ports": ``in_valid_i``,
``in_ready_o``, ``in_active_i``, ``in_op_i`` (``jice_aes_op_t``: ``ctr`` in block order, ``key``
from bit 255 down, ``key_size``), ``in_meta_i``, ``out_valid_o``, ``out_block_o`` (block order),
``out_meta_o``. Parameters ``Cfg`` (``jice_cfg_t``; the unit reads ``AesUnrolled`` and
``AesKeySizes``, bit 0 128, bit 1 192, bit 2 256, written ``Unrolled`` and ``KeySizes`` below) and
``MetaWidth``. The round, unrolled and iterative modules take the same ``Cfg``.

* The output has no stall. Blocks leave in the order they entered, in both implementations.
* ``in_active_i = 0`` marks a slot that needs no cipher (AAD, length, tag and end items). It
  carries valid and meta only: no data or key register of any stage is enabled for it, and
  ``out_block_o`` is undefined when it leaves.
* Unrolled: ``in_ready_o`` is constant 1 and the latency is fixed. Iterative: ``in_ready_o``
  (driven from registers only) is low while the loop slot arriving at stage 1 is occupied.
* A block with ``in_active_i = 1`` must name a built key size (assertion ``KeySizeBuilt_A``);
  the output of a block of an unbuilt size is undefined.

Round structure
===============

One round is four register stages (``jice_aes_round``). The initial AddRoundKey is folded into
stage 1 of round 1: the round-1 input is ``ctr ^ key[255:128]`` (round key 0 is w[0..3] for every
key size), so there is no separate stage for it.

=====  =================================================  =====================================
Stage  Data (16 bytes)                                    Key schedule (beside the data)
=====  =================================================  =====================================
1      S-box s1: isomorphic map, norm d                   S-box s1 of the 4 bytes of ``su``
2      S-box s2: inversion of d in GF(2^4)                S-box s2, window carried
3      S-box s3: products by d^-1, inverse map, affine    S-box s3: SubWord(su)
4      ShiftRows, MixColumns (not in the last round),     key step: 4 new words, round key,
       AddRoundKey                                        next ``su``
=====  =================================================  =====================================

Stage registers (12 bits per byte between s1, s2 and s3; 8 bits after s3): stage 1 holds
{ah, ah+al, d}, stage 2 {ah, ah+al, d^-1}, stage 3 and 4 the bytes. The key state is the window
(8 words), the SubWord input or output (32 bits) and the key size.

Composite-field S-box
=====================

The S-box is computed in GF((2^4)^2); there is no lookup table.

* GF(2^8): the FIPS 197 field, polynomial x^8 + x^4 + x^3 + x + 1 (FIPS 197, section 4.2).
* GF(2^4): polynomial x^4 + x + 1. Multiplication ``jice_gf4_mul`` (partial products reduced by
  x^4 = x + 1), squaring ``jice_gf4_sq`` (linear), inversion ``jice_gf4_inv`` = a^14 written as
  its algebraic normal form (AND and XOR terms per output bit).
* GF((2^4)^2): polynomial y^2 + y + lambda with lambda = x^3 + x^2 = {1100} (the trace of lambda
  is 1, so the polynomial is irreducible). An element is {ah, al} = ah*y + al.
* Isomorphism delta: GF(2^8) -> GF((2^4)^2) sends the AES generator x to beta = {0011}y + {0100}
  (``GfIsoRoot = 8'h34``), a root of x^8 + x^4 + x^3 + x + 1 in GF((2^4)^2); column j of delta is
  beta^j. ``jice_aes_iso_mat`` builds the matrix from beta at elaboration, and
  ``jice_aes_inv_iso_aff_mat`` builds the inverse map fused with the linear part of the affine
  transform, column j = A(delta^-1(e_j)). An elaboration check (``IsoMap_A``) confirms that beta
  is a root and that delta is one to one. Of the roots and lambda values tried, this one gives
  the fewest ones in the matrices with no row heavier than five.
* Inverse: (ah*y + al)^-1 = (ah*d^-1)*y + (ah + al)*d^-1 with d = lambda*ah^2 + ah*al + al^2.

Matrices (row i = output bit i; bit j of the row = input bit j; bits [7:4] are ah):

==============================  ==========================================================
Matrix                          Rows 7 .. 0
==============================  ==========================================================
delta                           a0 0c 72 ae c4 4a bc 91
A * delta^-1 (then XOR 63)      96 b0 4e 0d 53 87 21 33
==============================  ==========================================================

Stage split and logic depth, measured with Yosys (``synth; abc`` to two-input gates and MUX,
area-oriented mapping, one byte):

=====  ====================================================  =====  ===============
Stage  Logic                                                 Gates  Depth (levels)
=====  ====================================================  =====  ===============
s1     delta, ah*al, lambda*ah^2 + al^2, XOR into d          57     7
s2     GF(2^4) inversion of d (ANF)                          22     4
s3     ah*d^-1, (ah+al)*d^-1, A*delta^-1, XOR 63             80     6
=====  ====================================================  =====  ===============

s2 is the lightest stage; moving the last XOR of d into it would balance 6/5/6 but costs four
more register bits per byte (1,120 flops in the unrolled pipeline), which the 2.0 ns budget does
not need. Stage 4 (ShiftRows, MixColumns, AddRoundKey, bypass and last-round selects) measures
6 levels on the data; the key step measures 10 to 11 levels for a fixed round of the unrolled
pipeline and 16 levels with the round number as a signal (iterative loop). A block of a
bypassed round passes s1 and s3 through a 2:1 select (the byte rides in bits [11:4]).

Key schedule timing
===================

The key schedule of FIPS 197, section 5.2, produces words w[i]; round r uses w[4r..4r+3].
Each block carries a window of the last eight words (``jice_aes_win_t``, word a = w[n-1-a], n =
words known so far) and ``su``, the SubWord input of its current round. The key is loaded into
the window right-aligned (n = Nk), so ``su`` of round 1 is always w[Nk-1].

In round r the three S-box stages compute SubWord(su) beside the data. Stage 4 then computes
four new words w[n..n+3], n = Nk + 4(r-1):

  w[n+k] = w[n+k-Nk] XOR t_k,  t_k = SubWord term (RotWord and Rcon where i mod Nk = 0; plain
  SubWord for AES-256 where i mod 8 = 4) for the one word of the group that needs it, else
  w[n+k-1].

The round key w[4r..4r+3] is words 12-Nk .. 15-Nk of {window, new words}:

=========  ===================  ==========================  ===================================
Key size   Words made in r      Round key of r              Timing
=========  ===================  ==========================  ===================================
AES-128    w[4r .. 4r+3]        the four new words          made and used in the same stage 4
AES-192    w[4r+2 .. 4r+5]      two window, two new words   half a round ahead
AES-256    w[4r+4 .. 4r+7]      four window words           one round ahead
=========  ===================  ==========================  ===================================

AES-192 hazard. The word whose SubWord a group needs can lie inside the group itself: for
example w[18] = w[12] XOR SubWord(RotWord(w[17])) XOR Rcon and w[17] = w[11] XOR w[16] are both
made in round 4 (w[18..21]). The SubWord input is therefore prepared one round early: stage 4 of
round r also computes the ``su`` of round r+1, which is w[n+3] (a new word) or, for AES-192 with
r mod 3 = 1, w[n+5] = w[n-1] XOR w[n-2] XOR w[n+3], two words past the group (flag ``look``).
No stage holds an S-box behind an XOR chain or an XOR chain behind an S-box in the same cycle:
the S-box input of every round comes straight from a register, and the XOR network of stage 4
takes the S-box output from a register. The per-round controls (``sw_sel``, ``rot``, ``rcon``,
``look``, ``last``, ``bypass``) are a constant table ``AesRctlTable`` indexed by key size and
round, computed at elaboration from FIPS 197 section 5.2; an elaboration check
(``KeyCtl_A``) confirms that the next SubWord input is never w[n+4] or w[n+6].

AES-192 rounds 1 .. 4 as an example (the pattern repeats every three rounds):

=====  ==============  =======================  ================  ======================
Round  Words made      SubWord word (input)     Round key         ``su`` of next round
=====  ==============  =======================  ================  ======================
1      w[6..9]         w[6] (w[5], at input)    w[4..7]           w[11] (look-ahead)
2      w[10..13]       w[12] (w[11])            w[8..11]          unused
3      w[14..17]       none                     w[12..15]         w[17]
4      w[18..21]       w[18] (w[17])            w[16..19]         w[23] (look-ahead)
=====  ==============  =======================  ================  ======================

Mixed key sizes in flight
=========================

The unrolled pipeline is built for the largest configured size: Nmax = 14 rounds with AES-256,
12 with AES-192 as the largest, 10 with AES-128 only. A block of a shorter key passes its rounds
after Nr unchanged (``bypass``: s1 and s3 select the raw byte, stage 4 selects the stage-3
data). The last round of each size skips MixColumns. So every block has the same latency and
blocks of all sizes are mixed in any order, one per cycle.

Register enables (clock gating)
===============================

Each stage's registers are enabled by that stage's valid, as the clock-gating cells of the
synthesis flow expect:

* valid bits: reset, clocked every cycle;
* active flag and meta: enabled by valid (meta travels for inactive slots too);
* data and key size (and round number in the iterative loop): valid and active;
* key state (window, SubWord input and output): valid, active and key still needed. Rounds
  after a block's last round (bypass) and the stage-4 window after its last round are not
  clocked.

Data registers have no reset; nothing depends on their initial value.

Latency and throughput
======================

``jice_aes_pkg::jice_aes_latency(unrolled, key_sizes)`` returns 4 * Nmax, the cycles from the
input transfer to ``out_valid_o``: fixed for the unrolled pipeline, an upper bound for the
iterative one. ``jice_aes_max_in_flight`` returns the blocks in flight at most (latency when
unrolled, 4 when iterative).

===================================  ===========  ==========  =============================
Configuration                        KeySizes     Latency     Throughput
===================================  ===========  ==========  =============================
zonal-gateway, unrolled              111          56          1 block per cycle
unrolled, 128 and 192 only           011          48          1 block per cycle
unrolled, 128 only                   001          40          1 block per cycle
body-controller, iterative           101          40 (128),   4 blocks per 40 cycles (128),
                                                  56 (256),   4 per 56 (256)
                                                  <= 56
===================================  ===========  ==========  =============================

Register count
==============

Per round with all three sizes: stage 1 and 2 hold 192 data bits, 48 key S-box bits and the
256-bit window, stages 3 and 4 hold 128 data bits, 32 bits of SubWord and the window, plus key
size, valid, active and meta: about 1,840 + 4 * MetaWidth flops per round. Yosys ``synth``
counts (MetaWidth = 8, generic gates before technology mapping):

=========================  ========  ==============
Configuration              Flops     Cells (total)
=========================  ========  ==============
zonal-gateway, unrolled    25,633    102,049
body-controller, iterative 1,898     8,328
=========================  ========  ==============

The window is the minimum key state of AES-256 (eight words per block in flight); a build with
AES-128 only keeps four words, with AES-192 as the largest six.

Iterative mode
==============

``jice_aes_iter`` closes one ``jice_aes_round`` (round number carried in the stage registers)
into a loop: the stage-4 output feeds stage 1 again, so four blocks circulate, one per stage.

* Entry: a block enters at stage 1 when the slot arriving there is empty or is the one leaving
  (``in_ready_o``), with round number 1 and the initial AddRoundKey.
* Round count: each block runs Nr rounds of its own key size; the round number increments on
  every pass and saturates at 15 (past every Nr).
* In-order retire: each block gets a 2-bit sequence number at entry; ``out_seq_q`` names the
  next block to leave. A block leaves at the stage-4 output when it is done (last round
  finished, or inactive) and its sequence number equals ``out_seq_q``. A block that is done
  earlier than an older one (a shorter key behind a longer one) keeps circulating in bypass
  rounds, data unchanged and key registers not clocked, until it is the oldest. At most one
  block passes stage 4 per cycle, so the single output port suffices.
* Latency: 4 * Nr cycles for a block that does not wait; never more than 4 * Nmax, since every
  older block entered earlier and is itself out by 4 * Nmax after its entry (checked by
  ``LatencyBound_A``).
* Throughput: four blocks per 4 * Nr cycles for a stream of one key size. In a stream that
  alternates 128 and 256, the 128 blocks wait for the 256 blocks ahead of them and the rate is
  that of AES-256 (measured 14.0 cycles per block).
* Inactive slots take a loop slot for one pass (4 cycles) and leave in order.

Checks
======

Elaboration: ``Cfg.AesKeySizes`` nonzero (every nonzero subset is legal for both
implementations), ``MetaWidth >= 1``, isomorphism and key-control table checks.
Concurrent assertions: valid outputs known, ``in_ready_o`` constant when unrolled, key size
built for active blocks (top and stage 1 and 3 of each round), one-hot key-size decode, fixed
latency forward and backward and meta kept (unrolled), blocks in flight at most four, sequence
gap equals the block count, no output without a block in flight, full loop without exit means
not ready, input held and stable while not ready, latency bound (iterative).

Verification status
===================

Run during design as a smoke check (a throwaway bench outside the repository, not the unit
testbench, which is written separately from this specification):

* All 256 S-box inputs of the three stage functions against an independent S-box (brute-force
  inverse in GF(2^8) and the FIPS 197 affine transform): no mismatch.
* The three example vectors of FIPS 197, appendix C, and 300 to 4,000 random blocks per build
  with expected values from the Python cryptography package, key size changing on every block,
  random input gaps and random inactive slots, random initial register state: unrolled with
  KeySizes 111, 101, 011 and 001; iterative with 101, 111 and 100; all blocks matched, order and
  meta kept, latency 56/56/48/40 (unrolled) and at most 56 (iterative). Also with an input on
  every cycle (unrolled 111: 4,003 blocks in 4,063 cycles; iterative 101: 10.1 cycles per
  block with AES-128, 14.2 with AES-256) and with a reset in the middle of traffic (the blocks
  after the reset matched).
* Verilator ``-Wall`` lint and slang for both configurations and for both implementations,
  also with KeySizes 001, 010, 011, 100 and 110; Yosys ``read_slang``, ``hierarchy``, ``proc``,
  ``check -assert`` for both configurations and both implementations: clean.

Unit tests (the testbench and the reference model written from this specification):
``dv/unit/aes`` (zonal-gateway: unrolled, 111), ``aes_bc`` (body-controller: iterative, 101) and
``aes_mid`` (mid-range test configuration: iterative, AES-128 only), FIPS 197 appendix C and
random blocks against the reference model. The same testbench was also built, outside the suite,
with every nonzero ``Cfg.AesKeySizes`` for both implementations (14 builds, 4,000 random blocks
each): all passed, latency 40/48/56 (unrolled, by the largest size) and at most 40/48/56
(iterative). The iterative unit supports every key-size subset, AES-192 included.

Not run: timing on ASAP7 (the logic depths above are generic-gate counts), formal proofs and
coverage.
