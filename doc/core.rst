=========================================
Crypto core (``rtl/core``, ``rtl/tag``)
=========================================

``jice_gcm_core`` takes the formatter's items and turns them into output blocks and one job
result per job. It holds the AES pipeline (``jice_aes``), the GHASH unit (``jice_ghash``,
doc/ghash.rst), the tag unit (``jice_tag``), the delay FIFO beside the AES, the FIFOs behind it
with their credits, the lent-slot arbitration and the clock gate of the AES and GHASH.

Modules: ``jice_gcm_core`` (the core), ``jice_gcm_credit`` (credit counter), ``jice_gcm_ram_fifo``
(RAM FIFO with a prefetched flop output), ``jice_gcm_core_pkg`` (depths and FIFO entries),
``jice_tag`` (tag unit, ``rtl/tag``). References: NIST SP 800-38D, sections 6.5 (GCTR), 7.1 and
7.2 (tag, truncation, verification); "A Design of High-Performance AES-GCM Authenticated
Encryption Hardware Core in 90 nm CMOS Process" (translated title), section on clock gating.

Data flow
=========

::

   item, aes_op --+--> [AES input: hk_aes first] --> jice_aes (LA cycles) --+--> hk_aes_res
                  |                                                         | keystream
                  +--> delay FIFO (item fields) -------------------------> dispatch
                                                                            |
        +-------------------+-------------------+---------------------------+------------+
        v TEXT              v AAD, TEXT, LEN    v J0                        v job_last   |
   output-block FIFO   GHASH pending FIFO   E(K,J0) FIFO               job info FIFO     |
        |                   |                   |                           |            |
        v oblk_o            v                   +-----> jice_tag <----------+            |
                      jice_ghash --hash--> hash FIFO ---^    |                            |
   ivh, hk_mul --> round robin --> spill --> lent slots      v jres_o                     |
   hpow ---------> H-power FIFO --------> jice_ghash (with the hash's first block)       |

Each admitted item enters the AES (its counter block and key; the cipher datapath is enabled for
J0 and TEXT only, ``in_active_i``) and, in the same cycle, the delay FIFO (the whole item). The
AES keeps the order and has no stall, so each AES output of an item pops the delay FIFO head:

=========  =====================================================================================
Item       At the AES output
=========  =====================================================================================
J0         keystream = E(K, J0) to the E(K,J0) FIFO
AAD, LEN   ``data`` to the GHASH pending FIFO (LEN has ``hash_last``)
TEXT       out = (data XOR keystream) with the bytes past ``nbytes`` zeroed; the block goes, byte
           reversed into bus order, to the output-block FIFO (``last`` = ``text_last``); the
           ciphertext goes to GHASH: ``out`` when encrypting, ``data`` (masked) when decrypting.
           An item with an error status writes a zero output block.
TAG        nothing but the job info (its ``data`` is the expected tag)
END        nothing but the job info
job_last   the whole item to the job info FIFO (any kind)
=========  =====================================================================================

The lent AES slot ``hk_aes`` (E(K, 0^128) of a key install) has priority at the AES input; it is
marked by the AES meta bit, takes no delay-FIFO entry and returns on ``hk_aes_res`` in the cycle
it leaves the AES. The lent GHASH sources ``ivh`` (formatter IV hash, lend id 0) and ``hk_mul``
(H-power raw product, lend id 1) share the GHASH lend port through ``jice_rr_arb`` and a spill
register; the results return on ``ivh_res`` and ``hk_mul_res`` by id. The H powers of each data
hash wait in the H-power FIFO and enter GHASH with the hash's first block.

Tag unit
========

``jice_tag`` takes, per job in order, the job info item and, unless the info is ITEM_END, one
E(K,J0) block and one hash, all in the same cycle. Formatter contract: a normal job sends J0
first, then AAD and TEXT items, then LEN (``hash_last``) and, when decrypting, TAG; ``job_last``
is on LEN (encryption, GMAC) or TAG (decryption). A job whose status is decided before the crypto
(malformed, descriptor read error; no key if the formatter sends it so) sends one ITEM_END item
and has no E(K,J0) and no hash. Any other job has both, also when its status is an error (read
error on a data word, no key with the full item sequence): ``kind != ITEM_END`` decides.

Tag = hash XOR E(K,J0) (block order), cut to ``tag_len`` bytes (the first bytes of the block),
returned in ``jres.tag`` in bus order (byte 0 at [7:0]) with the bytes past ``tag_len`` zero, for
encryption and GMAC jobs with status ST_OK. Decryption: ``diff`` = (computed XOR expected) AND
mask(tag_len) over all 16 bytes, OR-reduced, in one cycle; the time does not depend on the data
or on the position of a difference. A difference gives ST_AUTH_FAIL when the status is ST_OK; an
error status from the items wins. Decryption and error results carry a zero tag. ``detail`` and
``tag_len`` come from the info item. The result goes through a spill register (``jice_spill_reg``):
``jres_valid_o`` one cycle after the join, one job per cycle, no combinational path from
``jres_ready_i`` to the inputs.

Credits and FIFO depths
=======================

The AES output cannot stall, so every FIFO it writes must have room when the item comes out.
``jice_gcm_credit`` counts, per FIFO, the free entries not yet promised: an item is admitted only
if it holds a credit for each entry it will write, the credit is taken at admission and returns
when the entry leaves its FIFO. Hence entries stored plus items in flight never exceed the
depth. Assertions: a credit is taken only while one is available, never returned above the
depth, and every FIFO push finds room.

==================  ============  ============  ============================================
FIFO                zonal-gw.     body-ctrl.    Depth and why
==================  ============  ============  ============================================
delay (item)        60, RAM       8, flops      AES slots in flight (56 unrolled, 4 iterative)
                                                + 4; admission needs its ``in_ready``
output blocks       60, RAM       8, flops      credit loop of a TEXT item: LA + 2 cycles
                                                (AES, push, pop, credit return); 1 item/cycle
                                                sustained with ``oblk_ready`` high
E(K,J0), info,      16 each       8 each        MaxJobs: one entry per job tag, so the
hash                                            credits never stop the formatter below the
                                                job-tag limit
H powers            10            3             one hash per 8 items in the AES window + 2:
                                                a 64-byte job with 16 bytes of AAD (7 or 8
                                                items) runs at 1 item per cycle
GHASH pending       8             8             no credit, see below
==================  ============  ============  ============================================

The FIFOs with more than 16 entries (``jice_gcm_ram_fifo``) keep their entries in a
``jice_ram_2p`` and prefetch them into a three-entry flop stage; an entry that finds the RAM
empty bypasses it (output the next cycle), so the delay FIFO head is ready at the AES output
(AES latency >= 4, checked at elaboration) and an output block leaves LA + 1 cycles after its
item entered.

GHASH pending FIFO: GHASH takes a block in every cycle that no lent slot takes, so the pending
FIFO grows only in cycles with a lent slot, by at most one entry (one AES output per cycle). A
lent slot is granted only while the FIFO holds at most PendDepth - 2 entries; then the FIFO never
holds more than PendDepth - 1 entries and is never full when written. No admission credit is
needed for it, and a burst of up to PendDepth - 1 lent slots (an IV hash of a 64-byte IV is 5)
has priority over data blocks even while items stream. A longer burst during a saturated stream
continues at the rate of the stream's gaps (one per J0, TAG or END item). A first block waits in
GHASH until its H powers are there; the formatter pushes them no later than the hash's first item,
which an assertion checks.

Deadlock freedom: items are admitted in order, so the oldest job in any of the job FIFOs has all
its items admitted; the tag unit can join it as soon as its hash is out, which needs only GHASH
(never blocked by the output side). The output blocks of a later job wait for credits only behind
all items of earlier jobs.

Clock gating
============

The AES and GHASH run on ``jice_clk_gate`` output; FIFOs, credits, the arbiter, the spill register
and the tag unit run on ``clk_i`` (they have valid-driven enables). ``gate_en_q`` (a register,
reset 1) enables the edge at the end of the current cycle. The core is active while an item,
``hk_aes`` or a granted-to-be lent slot is valid, an AES slot is in flight (counter of slots in
minus slots out), the pending FIFO holds a block, or a GHASH slot was taken in the last L + 2
cycles (the result valid register must clear before the gate closes). After IdleCycles = 4
quiet cycles the gate closes. Wake-up: an input valid makes the core active; ``gate_en_q`` rises
the next cycle, and the inputs into the gated units (``item_ready_o``, ``hk_aes_ready_o``, the
lent-slot grant) are held low while it is clear, so the first item waits one cycle after an idle
period of at least five cycles and never enters a stopped pipeline. Assertions: no AES input or
output and no GHASH slot or result while the gate is clear. ``test_en_i`` forces the gate open.

``idle_o`` (registered): not active, no lent request or arbiter output pending, every credit home
(all FIFOs empty, nothing in flight), the H-power FIFO empty and no job result waiting.

Latencies and throughput
========================

Zonal-gateway (LA = 56, the AES-256 pipeline; L = 4), ``oblk_ready`` and ``jres_ready`` high, no
lent slots; measured in the smoke simulation below:

* item in -> output block valid: LA + 1 = 57 cycles (AES, then the output FIFO bypass).
* last LEN item in -> job result valid: LA + L + 4 = 64 cycles (AES, pending FIFO 1, GHASH L + 1,
  hash FIFO 1, tag unit output register 1); a TAG item after LEN arrives earlier than the hash.
* IV hash (``ivh``): last block taken -> ``ivh_res`` L + 2 cycles (spill register, GHASH L + 1).
* throughput: one item per cycle; 100 jobs of 64-byte text and 16-byte AAD (740 items) in 740
  cycles, 50 jobs of 256 bytes (973 items) in 973 cycles: back-to-back jobs add no bubble. Jobs of
  fewer than about 8 items are bounded by the H-power FIFO (10 hashes per AES window): a random
  mix of 0- to 100-byte jobs ran 1,704 items in 1,811 cycles.

Body-controller (iterative AES): output block LA + 1 = 57 cycles after a TEXT item of an AES-256
job when the loop is free; the throughput is the iterative AES's (four blocks per 4 Nr cycles,
an inactive slot also takes a loop slot).

What was run
============

Throwaway smoke checks run during design in the build folder (not project tests; the unit and top
testbenches are written separately from this specification): ``jice_gcm_core`` with the real
``jice_aes`` at both configurations, items built by a Python model of the formatter contract with
expected outputs and tags from the Python cryptography package's AESGCM (96-bit and other IVs,
AES-128/192/256, AAD and text of 0 to 100 bytes, every tag length, GMAC, decryption with forged
tags, read-error and ITEM_END jobs), random gaps, idle periods that close the clock gate, random
back-pressure on both outputs, random lent IV-hash, raw-product and AES slots (expected from
Python), all assertions on; a planted off-by-one in the lent-slot grant was caught by the
pending-FIFO assertion. Lint (Verilator -Wall, slang) and Yosys ``check -assert`` on both
configurations.
