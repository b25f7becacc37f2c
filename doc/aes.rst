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

Ports as in the architecture specification, section "Unit ports": ``in_valid_i``, ``in_ready_o``,
``in_active_i``, ``in_op_i`` (``jice_aes_op_t``: ``ctr`` in block order, ``key`` from bit 255 down,
``key_size``), ``in_meta_i``, ``out_valid_o``, ``out_block_o`` (block order), ``out_meta_o``, and
``test_en_i`` (forces every bank clock gate open, for scan) and ``key_purge_i`` (section "Key
material"). Parameters ``Cfg`` (``jice_cfg_t``; the unit reads ``AesUnrolled`` and ``AesKeySizes``,
bit 0 128, bit 1 192, bit 2 256, written ``Unrolled`` and ``KeySizes`` below) and ``MetaWidth``. The
round, unrolled and iterative modules take the same ``Cfg``.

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

=====  ==============================================  ==========================================
Stage  Data (16 bytes)                                 Key schedule (beside the data)
=====  ==============================================  ==========================================
1      S-box s1: isomorphic map, norm d                S-box s1 of the 4 bytes of ``sub_word_in``
2      S-box s2: inversion of d in GF(2^4)             S-box s2, window carried
3      S-box s3: products by d^-1, inverse map,        S-box s3: SubWord(``sub_word_in``)
       affine
4      ShiftRows, MixColumns (not in the last round),  key step: 4 new words, round key,
       AddRoundKey                                     next ``sub_word_in``
=====  ==============================================  ==========================================

Stage registers (12 bits per byte between s1, s2 and s3; 8 bits after s3): stage 1 holds
{ah, ah+al, d}, stage 2 {ah, ah+al, d^-1}, stage 3 and 4 the bytes. The key state is the window
(8 words), the SubWord input or output (32 bits) and the key size. Each stage has a data bank
and a key bank (section "Key material" names them), each on its own clock gate.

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
words known so far) and ``sub_word_in``, the SubWord input of its current round. The key is
loaded into the window right-aligned (n = Nk), so ``sub_word_in`` of round 1 is always w[Nk-1].

In round r the three S-box stages compute SubWord(``sub_word_in``) beside the data. Stage 4 then
computes four new words w[n..n+3], n = Nk + 4(r-1):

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

AES-192 hazard. The word whose SubWord a group needs can lie inside the group itself: for example
w[18] = w[12] XOR SubWord(RotWord(w[17])) XOR Rcon and w[17] = w[11] XOR w[16] are both made in
round 4 (w[18..21]). The SubWord input is therefore prepared one round early: stage 4 of round r
also computes the ``sub_word_in`` of round r+1, which is w[n+3] (a new word) or, for AES-192 with r
mod 3 = 1, w[n+5] = w[n-1] XOR w[n-2] XOR w[n+3], two words past the group (flag ``look``). No stage
holds an S-box behind an XOR chain or an XOR chain behind an S-box in the same cycle: the S-box
input of every round comes straight from a register, and the XOR network of stage 4 takes the S-box
output from a register. The per-round controls (``sw_sel``, ``rot``, ``rcon``, ``look``, ``last``,
``bypass``) are a constant table ``AesRctlTable`` indexed by key size and round, computed at
elaboration from FIPS 197 section 5.2; an elaboration check (``KeyCtl_A``) confirms that the next
SubWord input is never w[n+4] or w[n+6].

AES-192 rounds 1 .. 4 as an example (the pattern repeats every three rounds):

=====  ==============  =======================  ================  ===============================
Round  Words made      SubWord word (input)     Round key         ``sub_word_in`` of next round
=====  ==============  =======================  ================  ===============================
1      w[6..9]         w[6] (w[5], at input)    w[4..7]           w[11] (look-ahead)
2      w[10..13]       w[12] (w[11])            w[8..11]          unused
3      w[14..17]       none                     w[12..15]         w[17]
4      w[18..21]       w[18] (w[17])            w[16..19]         w[23] (look-ahead)
=====  ==============  =======================  ================  ===============================

Mixed key sizes in flight
=========================

The unrolled pipeline is built for the largest configured size: Nmax = 14 rounds with AES-256,
12 with AES-192 as the largest, 10 with AES-128 only. A block of a shorter key passes its rounds
after Nr unchanged (``bypass``: s1 and s3 select the raw byte, stage 4 selects the stage-3
data). The last round of each size skips MixColumns. So every block has the same latency and
blocks of all sizes are mixed in any order, one per cycle.

Clock gates and register enables
================================

Control state runs on ``clk_i`` with reset: the valid bits (clocked every cycle), the active
flag and meta (enabled by valid; meta travels for inactive slots too), the key size, the "key
still needed" flag and, in the iterative loop, the round number (enabled by valid and active).

The datapath of each stage is two banks without reset, each clocked through its own
``jice_clk_gate`` (the platform's ICG cell at synthesis) instead of an enable multiplexer:

=====  ========================  ==============================================  ===============
Stage  Data bank, gate           Key bank, gate                                  Bits (data/key)
=====  ========================  ==============================================  ===============
1      ``s1_data_q``,            ``s1_key_sbox_q``, ``s1_key_win_q``,            192 / 48 + 32W
       ``u_s1_data_cg``          ``u_s1_key_cg``
2      ``s2_data_q``,            ``s2_key_sbox_q``, ``s2_key_win_q``,            192 / 48 + 32W
       ``u_s2_data_cg``          ``u_s2_key_cg``
3      ``s3_data_q``,            ``s3_sub_word_q``, ``s3_key_win_q``,            128 / 32 + 32W
       ``u_s3_data_cg``          ``u_s3_key_cg``
4      ``s4_data_q``,            ``s4_sub_word_in_q``, ``s4_key_win_q``,         128 / 32 + 32W
       ``u_s4_data_cg``          ``g_s4_key_cg.u_s4_key_cg`` (not in the last
                                 round of the unrolled pipeline)
=====  ========================  ==============================================  ===============

W is the window size in words (8 with AES-256 built, 6 with AES-192 as the largest, 4 with
AES-128 only). ``s1_key_sbox_q`` and ``s2_key_sbox_q`` hold the S-box stages s1 and s2 of the
SubWord input, ``s3_sub_word_q`` SubWord of it, ``s4_sub_word_in_q`` the SubWord input of the
next round, ``sX_key_win_q`` the key-schedule window.

Gate enable of a bank: its load condition, or ``key_purge_i``.

* Data bank: valid and active of the slot entering the stage.
* Key bank: valid, active and key still needed: stages 1 to 3 of a round up to the block's Nr,
  stage 4 of a round before its Nr (the window after the last round is not needed). Rounds after
  a block's last round (bypass) load no key bank.

The enables come from the previous stage's control registers (valid, active, key still needed)
and, for the stage-4 key bank, the last-round flag of the round-control table on the stage-3 key
size (and round number) register: a few gate levels, settled long before the edge. Stage 1 of
round 1 (and of the iterative loop) takes its enable from the unit inputs, the same signals
that feed the stage-1 control registers. A bank whose gate opens without a load takes zero
(D = load ? next : 0): the pipeline never stalls, so a bank that is not loaded at an edge holds
no block that needs it after that edge. Hence ``test_en_i = 1`` (every gate open) leaves the
function unchanged, the banks that no block loads being cleared on every edge.

Gates: 8 per round, 111 in the unrolled pipeline with AES-256 built: the last round has no
stage-4 key bank (``jice_aes_round`` parameter ``KeyOut`` = 0; the window after the last round is
never loaded and nothing reads it, and a hierarchical synthesis would keep a bank on a module
port), 8 in the iterative unit. ``jice_gcm_core`` clocks the whole unit with its own gated clock,
so each bank gate sits behind the core's gate. Only narrow control stays on ``clk_i`` with an
enable (active, meta, key size, "key still needed": 265 flops in the unrolled pipeline with
MetaWidth = 1, section "Register count").

The gate enables are combinational from registers (the previous stage's valid, active and
key-needed flags, or the unit's inputs, which come from registers of the crypto core) and from
``key_purge_i`` (a register of the context store). ``jice_clk_gate`` latches the enable while the
clock is low (the ICG cell at synthesis), so a change of the enable in the high phase can neither
cut nor add a pulse; the enable only has to settle before the rising edge, like a D input.
``test_en_i`` reaches every gate (``SE`` of the ICG cell).

Key material
============

Every data bank and key bank holds key material. The key banks hold the key schedule; the data
banks hold the cipher state, which in round 1 is a bytewise invertible image of ctr XOR key (the
counter is not secret). The control registers (valid, active, meta, key size, round, key still
needed) hold none.

Hierarchical names, below ``jice_aes`` (``u_aes`` in ``jice_gcm_core``):

* unrolled: ``g_unrolled.u_aes.g_round[r].u_round.BANK``, r = 1 .. Nmax;
* iterative: ``g_iterative.u_aes.u_round.BANK``;

with BANK one of ``s1_data_q``, ``s2_data_q``, ``s3_data_q``, ``s4_data_q``, ``s1_key_sbox_q``,
``s1_key_win_q``, ``s2_key_sbox_q``, ``s2_key_win_q``, ``s3_sub_word_q``, ``s3_key_win_q``,
``s4_sub_word_in_q``, ``s4_key_win_q``. No other register of the unit holds key or cipher
state (``jice_aes_iter`` adds only sequence numbers and a count).

Purge. ``key_purge_i`` (the context store's one-cycle pulse at the end of every zeroize and
install) opens every bank gate for one edge. A bank loaded at that edge takes its block, of a
context still in flight (the store drains the purged context first); every other bank takes
zero, also a bank that carried a block with ``in_active_i = 0`` or a block in a bypass round,
whose contents are a stale copy. A block that occupies a stage at the pulse moves on at the same
edge, as always, and comes out right. After the edge a bank is nonzero only if the active block
in its stage needs it (assertions ``PurgeS1Data_A`` .. ``PurgeS4Key_A``; the unit test checks
every bank after every edge). Later, a bank that no block loads again keeps the last copy it
took (of a block of another context) until the next load or purge. The unit samples
``key_purge_i`` on its own clock: in ``jice_gcm_core`` the core's clock gate opens on the pulse
(doc/core.rst), so the purge also reaches a sleeping core.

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

The clock gates and the purge add no register stage: measured by the unit tests (``dv/bin/run_test
dv/unit/aes``, ``aes_bc``, ``aes_mid``, first-block latency and the range over all blocks), 56
(zonal-gateway, every block), 4 to 56 (body-controller) and 4 to 40 (mid-range; 4 is an inactive
slot), the same as the enable-multiplexer version before on the same seeds.

Register count
==============

Per round with all three sizes: stage 1 and 2 hold 192 data bits, 48 key S-box bits and the
256-bit window, stages 3 and 4 hold 128 data bits, 32 bits of SubWord and the window, plus key
size, valid, active and meta: about 1,840 + 4 * MetaWidth flops per round. Yosys ``synth``
counts (MetaWidth = 8, generic gates before technology mapping):

==========================  ========  ==============
Configuration               Flops     Cells (total)
==========================  ========  ==============
zonal-gateway, unrolled     25,633    102,049
body-controller, iterative  1,898     8,328
==========================  ========  ==============

The window is the minimum key state of AES-256 (eight words per block in flight); a build with
AES-128 only keeps four words, with AES-192 as the largest six.

Synthesis with the clock gates (``syn/run_synth aes zgw`` and ``syn/run_synth aes bc``: the stock
flow's synthesis step, hierarchical, ASAP7 at the slow corner, 2.0 ns, before placement;
MetaWidth = 1):

=======================================  ==========================  ==========================
Figure                                   zonal-gateway, unrolled     body-controller,
                                         (111)                       iterative (101)
=======================================  ==========================  ==========================
cells                                    183,598                     14,002
area                                     23,619.9 um^2 (270.0 kGE)   1,797.5 um^2 (20.5 kGE)
flops                                    25,569                      1,843
ICG cells                                111                         8
flops with an enable and no ICG          265 (round control)         47 (loop control)
latches                                  0                           0
worst setup slack, register to register  +1,169.8 ps                 +1,046.8 ps
worst setup slack, 30 % port delays      +754.2 ps                   +704.6 ps
=======================================  ==========================  ==========================

The worst register-to-register path at zonal-gateway runs from round 1's stage-3 key size to a
stage-4 data bit; with port delays, from ``in_op_i`` to round 1's stage-1 key S-box bank. Before
the gates (``make synth UNIT=aes`` on the earlier RTL with enable multiplexers on every bank, as
the README's results give it): 215,110 cells, 26,897.1 um^2, +1,252.3 ps and +748.3 ps at
zonal-gateway; 16,181 cells, 1,999.6 um^2, +1,094.6 ps and +673.8 ps at body-controller. The
first zonal-gateway run with the gates, before the last round's stage-4 key bank was left out,
gave 112 ICG cells, 25,858 flops, 185,144 cells and 23,829.0 um^2.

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
Concurrent assertions: valid outputs and ``key_purge_i`` known, ``in_ready_o`` constant when
unrolled, key size built for active blocks (top and stage 1 and 3 of each round), one-hot
key-size decode, after a purge every bank zero unless the active block of its stage needs it
(eight per round, ``PurgeS1Data_A`` .. ``PurgeS4Key_A``), fixed latency forward and backward and
meta kept (unrolled), blocks in flight at most four, sequence gap equals the block count, no
output without a block in flight, full loop without exit means not ready, input held and stable
while not ready, latency bound (iterative).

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
random blocks against the reference model, with key purge pulses at random (3 % of the cycles)
in the middle of traffic, a phase with ``test_en_i`` set, and one purge with the unit idle. After
every edge the testbench probes each bank by name: from the blocks in flight it knows which
stage each block occupies and whether it still needs its key; a bank that no such block loaded
must be zero after a purge or with ``test_en_i`` set, and must hold its value otherwise (its gate
stayed closed). ``aes_asap7`` (zonal-gateway, 6,000 blocks) builds the unit with
``JICE_ASAP7_CELLS``, every bank gate on the platform's ICG cell model, and also checks the count
of ICG cells against section "Clock gates and register enables" (111). All four passed
(``dv/bin/run_test dv/unit/aes``, ``aes_bc``, ``aes_mid``, ``aes_asap7``):

==============  ======  ==================  ================  ===================  ===========
Test            Blocks  Purge edges (busy,  Edges with        Bank checks (zero /  Latency
                        idle)               ``test_en_i``     held)
==============  ======  ==================  ================  ===================  ===========
aes (zgw)       20,045  669 (667, 2)        1,414             129,127 / 3,560,778  56
aes_bc          6,043   1,427 (1,120, 2)    3,532             11,444 / 139,604     4 .. 56
aes_mid         6,041   1,124 (845, 2)      2,744             8,934 / 114,774      4 .. 40
==============  ======  ==================  ================  ===================  ===========

A copy of the round with the purge left out of the stage-4 key gate (``build/`` only) failed
``aes_mid`` (the bank check and ``PurgeS4Key_A``). The same testbench was also built, outside the
suite (configuration packages in ``build/`` only), with every nonzero ``Cfg.AesKeySizes`` for both
implementations on the current RTL (14 builds, 3,000 random blocks each, purges, ``test_en_i``
phase and the bank checks included): all passed, latency 40/48/56 (unrolled, by the largest
size) and at most 40/48/56 (iterative). The iterative unit supports every key-size subset,
AES-192 included.

Synthesis: section "Register count".

Lint on the current RTL: Verilator ``-Wall``, slang with ``-Werror=inferred-latch`` and Yosys
``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert`` on ``jice_aes`` at
zonal-gateway, body-controller and the mid-range configuration, and ``make lint-verilator
lint-slang`` (whole engine): clean.

Not run: formal proofs and coverage of the unit alone (the top-level coverage run counts the
unit's lines, the coverage document).