=====================================
Job formatter (``rtl/fmt``)
=====================================

``jice_fmt`` turns each job of the scheduler and its read data into the crypto core's items: the
J0 block, AAD, text, length and expected-tag blocks with their counters, byte counts, GHASH
powers and flags. It reads the job's context from the context store, issues the job's IV, AAD,
text and tag reads, computes J0 of IVs other than 96 bits in lent GHASH slots, and owns the job
tags. Ports are those of the architecture specification, section "Unit ports".

References: NIST SP 800-38D, sections 6.2 (inc32), 6.4 (GHASH) and 7.1 (J0, the length block);
"High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications", section on the parallel
GHASH (the tail powers H^n..H that the ``pow`` field selects).

Structure
=========

::

              +----------------------- request side ---------------------------+
   job_i ---->| intake: tag, job record, read record, context number           |
              |   |job FIFO (JobFifoDepth)  |request FIFO (4)  |ctx FIFO (2)   |--> ctx_req
   rseg_i --->|   |                         +-> jice_fmt_rdreq ---------------|--> rd_req
              +---|------------------------------------------------------------+
                  | head                                       ctx_rsp (held by the store)
              +---v------------------------- data side -------------v----------+
   rd_data -->| jice_fmt_blk --RD_IV------> jice_fmt_ivh (J0) <------+ ivh_o --|--> core
              |   (blocks)    \                 | done, J0            ivh_res <|--- core
              |                \--AAD,TEXT,TAG-> jice_fmt_item ----------------|--> items, hpow
              +----------------------------------------------------------------+
   jres_done ---> jice_fmt_tags (free tags, ctx_busy_tags) <-- ctx_req taken (context read)

==================  =============================================================================
Module              Function
==================  =============================================================================
jice_fmt            Intake, the three FIFOs, block routing by read client, interface assertions.
jice_fmt_tags       Job tag table: lowest free tag, release on job result, context of each tag,
                    which tags read their context, registered parallel compare for
                    ``ctx_busy_tags_o``.
jice_fmt_rdreq      Read requests of one job per record, one request per cycle.
jice_fmt_blk        Read words (bus order) to 16-byte blocks (block order, zero past the valid
                    bytes); two words per block at DataWidth 64. Spill register at the output.
jice_fmt_ivh        IV-hash sequencer: J0 of IVs other than 96 bits through ``ivh``.
jice_fmt_item       Item generator: the items of each job, one per cycle; H powers on ``hpow``.
jice_fmt_pkg        Block counts, the block record and the block-count helper.
jice_fmt_types.svh  Job and read-request records, whose widths follow the configuration,
                    declared in each module from its Cfg. The word mask and power helpers
                    are functions of the modules that use them.
==================  =============================================================================

Request side
============

The intake takes a job when a tag is free and the job FIFO, the request FIFO and the context
request FIFO all have room (``job_ready_o`` depends on registers only). In that cycle it
allocates the lowest free tag and pushes:

* the job record (``fmt_job_t``) into the job FIFO: tag, status and detail, ``verify``, IV length,
  the inline IV in block order with the bytes past ``iv_len`` cleared, AAD and text lengths and
  their block counts ceil(len/16), tag length;
* for a job with status ST_OK that reads anything, the read record into the request FIFO;
* for a job with status ST_OK, its context number into the context request FIFO
  (``ctx_req_o``).

``verify`` = DIR and not GMAC. A GMAC job always produces its tag, whatever DIR says (the
programming model writes the tag of every GMAC job); only a decryption reads and checks one.
The items carry ``verify`` in their ``dir`` field.

``jice_fmt_rdreq`` issues each job's requests in a fixed order, one per cycle, from an output
register: IV (client RD_IV, ``iv_len`` bytes at the IV pointer, ``last``; only when IV_LEN > 16),
the AAD segments from the read-segment stream (RD_AAD, ``last`` on the final one), the text
segments (RD_TEXT, ``last`` on the final one), and for ``verify`` the expected tag (RD_TAG,
TAG_LEN bytes at the tag pointer, ``last``). The user field carries the job tag. It takes the
next read record in the cycle it issues the current job's last request, so the requests of
consecutive jobs follow without a gap. A compact job needs two or three requests.

The request side runs ahead of the data side by up to JobFifoDepth jobs (default MaxJobs), so
the reads of the following jobs are in flight while the current job streams; the context
requests of those jobs are answered in order by the context store, which keeps one response in
its output register and reads the next one when that is taken (one read per 3 cycles, so only
empty jobs back to back lose a cycle each).

Assumption on the scheduler: it presents all read segments of a job without waiting for a read.
The read arbiter keeps a stream's segments together until ``last``, so a segment that depended
on a list read behind the formatter's open stream would deadlock.

Data side
=========

``jice_fmt_blk`` assembles the read stream into blocks (DataWidth 128: one word per block;
DataWidth 64: the first word of a block waits in a register, the block leaves with the second
word or alone when the stream ends on the first). Every stream starts on a block boundary, so a
block never mixes streams; a block's ``err`` is the OR of its words' flags. Blocks of client
RD_IV go to ``jice_fmt_ivh``, the others to ``jice_fmt_item``.

``jice_fmt_ivh`` works on the job at the head of the job FIFO while the item generator still
streams the jobs in front of it. For a job with status ST_OK, an installed context and
IV_LEN != 12 it sends the IV hash blocks on ``ivh_o`` (``raw`` = 0): the IV, zero padded (from
the descriptor for up to 16 bytes, else from the RD_IV stream), then 0^64 || [len(IV)]_64;
block i of n has ``h`` = H^min(q, n - i), ``first`` on the first and ``last`` on the length
block. The H powers come from the head's context response, which the store holds until the item
generator takes it. ``ivh_res`` becomes J0. For a context without a key, or whose usage policy
forbids the job, it drops the RD_IV stream instead. The H power in the lent-slot register is
zeroed once the slot is taken. One IV hash is in flight at a time. A read error on the IV stream
marks the job.

``jice_fmt_item`` starts a job when the job FIFO head is valid, its J0 is ready (96-bit IV: at
once; else ``jice_fmt_ivh`` done), its context response is valid (status ST_OK) and the
previous job's H powers have left. In that cycle it takes the context response, loads the job's
key into the AES operand register and the H powers into the ``hpow`` register (both zero when
the context has no key or its policy forbids the job). The key is zeroed when the job's last
item is taken (unless the next J0 loads another in that cycle), the ``hpow`` register when the
core takes the powers, so no copy of a key or H stays in the formatter behind its job.

Usage policy (``ctx_rsp_policy_i``, checked against the job at the job FIFO head, programming
model status ST_POLICY): the job is allowed when ``allow_lookaside`` is set, the bit of its queue
in ``queues`` is set, its direction is allowed (``allow_decrypt`` for a decryption that verifies a
tag, ``allow_encrypt`` for an encryption or a GMAC job) and, on a ``gmac_only`` context, it has no
text. A job with a key and a forbidden use runs like a job without a key, with status ST_POLICY.

Item contract
=============

Every item carries ``job`` (tag), ``dir`` (``verify``), ``tag_len`` and ``status``; every item
of a normal job carries the job's key and key size in ``aes_op_o`` (they change only with J0).
``detail`` is MAL_NONE except on END items of scheduler errors.

=========  ==================================================================================
Kind       Fields
=========  ==================================================================================
J0         First item of every normal job. ``ctr`` = J0: IV || 0^31 || 1 for a 96-bit IV,
           else the IV hash. AES active (E(K, J0) for the tag unit).
AAD        ``data`` = AAD block in block order, zero padded; ``pow``; ``hash_first`` on the
           first hash block of the job.
TEXT       ``ctr`` = inc32 of the previous counter, the first is inc32(J0): the low 32 bits wrap
           modulo 2^32, bits 127:32 never change. ``data`` = text block, zero padded;
           ``nbytes`` = 16, or TEXT_LEN mod 16 (if not 0) on the last; ``text_last`` on the
           last; ``pow``; ``hash_first`` when the job has no AAD.
LEN        ``data`` = [len(A)]_64 || [len(C)]_64 in bits; ``pow`` = 1; ``hash_last``;
           ``hash_first`` when the job has neither AAD nor text; ``job_last`` unless ``verify``.
TAG        ``verify`` only, after LEN: ``data`` = expected tag in block order, zero past
           ``tag_len``; ``job_last``.
END        The only item of a job with status other than ST_OK from the scheduler (status
           and detail from the scheduler); ``job_last``.
=========  ==================================================================================

``pow`` of a hash block (AAD, TEXT, LEN) is min(q, hash blocks left including itself); the
job has ceil(AAD_LEN/16) + ceil(TEXT_LEN/16) + 1 hash blocks, known from the job. ``pow`` is 0
on J0, TAG and END items. The H powers of the job (``hpow`` = H^1..H^q) are taken by the core
before or in the cycle the first hash item enters the output register: the first hash item
waits for them.

A read error (``err`` on a word of the job's IV, AAD, text or tag stream) sets ST_RD_ERR on the
item that holds the word and on every later item of the job; the job keeps all its items, so
the core's accumulators are released normally. An IV stream error marks J0 and all items.

A job whose context has no key still has its reads in flight (the request side runs ahead of
the context response), and the write DMA expects its output bytes. The item generator runs the
job's normal sequence with status ST_NO_KEY on every item (ST_POLICY when the context has a key
but its policy forbids the job), with a zero key and zero powers; the crypto core writes zero
output blocks for items with an error status and the tag unit reports the status.
``jice_fmt_ivh`` drops the IV stream of such a job (J0 is not needed).

Item sequences
==============

q = 4 (zonal-gateway) unless noted; ``h/f``, ``h/l``, ``t/l``, ``j/l`` are hash_first,
hash_last, text_last and job_last.

Encryption, 96-bit IV, 16-byte AAD, 64-byte text (the 10-cycle target job): six hash blocks.

===  =====  ======================  ====================  ======  ===  ====================
#    kind   ctr                     data                  nbytes  pow  flags
===  =====  ======================  ====================  ======  ===  ====================
0    J0     IV || 00000001          --                    --      --
1    AAD    (J0, unchanged)         A0                    --      4    h/f
2    TEXT   IV || 00000002          P0                    16      4
3    TEXT   IV || 00000003          P1                    16      4
4    TEXT   IV || 00000004          P2                    16      3
5    TEXT   IV || 00000005          P3                    16      2    t/l
6    LEN    (unchanged)             [128]_64 || [512]_64  --      1    h/l, j/l
===  =====  ======================  ====================  ======  ===  ====================

Lane 0 takes blocks 0 and 4 (A0 H^4, then times H^2), lane 1 blocks 1 and 5, lanes 2 and 3
blocks 2 and 3: the XOR of the lanes is A0 H^6 + P0' H^5 + ... + L H, the GHASH of SP 800-38D.

Decryption, 20-byte IV (pointer), no AAD, 20-byte text, 12-byte tag. Reads: RD_IV (20 bytes),
RD_TEXT, RD_TAG (12 bytes). IV hash on ``ivh``: IV bytes 0..15 with h = H^3 (first), IV bytes
16..19 || 0^96 with h = H^2, 0^64 || [160]_64 with h = H (last). Items:

===  =====  ======================  ====================  ======  ===  ====================
#    kind   ctr                     data                  nbytes  pow  flags
===  =====  ======================  ====================  ======  ===  ====================
0    J0     J0 = IV hash            --                    --      --
1    TEXT   inc32(J0)               C0                    16      3    h/f
2    TEXT   inc32(inc32(J0))        C1 || 0^96            4       2    t/l
3    LEN    (unchanged)             [0]_64 || [160]_64    --      1    h/l
4    TAG    (unchanged)             T0..T11 || 0^32       --      --   j/l
===  =====  ======================  ====================  ======  ===  ====================

GMAC, 40-byte AAD: J0, AAD (pow 4, h/f), AAD (pow 3), AAD (8 bytes, zero padded, pow 2),
LEN ([320]_64 || [0]_64, pow 1, h/l, j/l). Text requests: none.

Empty encryption (no AAD, no text): J0, LEN ([0]_64 || [0]_64, pow 1, h/f, h/l, j/l).

At q = 2 (body-controller) the target job's powers are 2, 2, 2, 2, 2, 1.

ST_MALFORMED or ST_DESC_RD_ERR from the scheduler: one END item with that status and detail;
no context read and no read request.

Context without a key: the job's reads are issued; J0, AAD, TEXT, LEN (and TAG) items as for a
normal job, each with status ST_NO_KEY; a long IV stream is dropped.

Read error on the third of five text blocks of an encryption: J0, AAD and the first two TEXT
items have ST_OK; the last three TEXT items and LEN have ST_RD_ERR.

Counter wrap: with J0 low word 0xFFFFFFFE the TEXT counters end in FFFFFFFF, 00000000,
00000001, with bits 127:32 those of J0.

Byte order
==========

Read words are in bus order (stream byte i at bits 8i+7:8i); blocks leave in block order (byte 0
at bits 127:120) through a byte reversal in ``jice_fmt_blk``. The inline IV of the job record is
in bus order and is reversed at the intake. The length blocks are big-endian 64-bit bit counts
in block order.

Timing and throughput
=====================

Latencies: job in to first item (96-bit IV) 2 cycles when its context response is waiting, 4
with the context store's 2-cycle read; read request 1 cycle after its record reaches the head;
read word to item 2 cycles (assembler spill register, item register).

One item per cycle: the item generator issues one item in every cycle in which its input is
present and ``item_ready_i`` (or the empty output register) allows, and the first item of the
next job follows the last item of the current job in the next cycle: the next job's record is
at the job FIFO head, its context response waits in the store's output register (requested
long before by the request side), J0 of a 96-bit IV is formed from the record without delay,
and the previous H powers have been taken. Items per job: 1 + ceil(A/16) + ceil(C/16) + 1, plus
1 for a decryption. The request side issues one read request per cycle (two for a compact job)
and one context request per cycle, far above the item rate for the target jobs.

Job tags: a tag is held from the intake (its read requests carry it) until the job result
leaves the crypto core, T_tag = read latency to the job's first data + items + core latency
(AES pipeline and tag unit). The job rate is bounded by MaxJobs / T_tag. With a 50-cycle read
latency and a 60-cycle core latency, 16 tags give about 7.7 cycles per 64-byte job: within the
10-cycle target, but not 7. At DataWidth 64 (body-controller) a block takes two bus words and
8 tags bound such jobs to about 16 cycles.

IVs other than 96 bits cost a bounded bubble. With T_ivh the core's IV-hash latency (last block
taken to ``ivh_res``): an inline IV (1..16 bytes) starts hashing 2 cycles after the previous job
started and needs 2 blocks, the output register, T_ivh and 2 cycles of hand-over, about
T_ivh + 6 cycles from one such job's J0 to the next; it is hidden behind a previous job of at
least that many items. An IV read through its pointer arrives behind the previous job's data,
so the bubble after that job's last data word is about ceil(IV_LEN/16) + 1 + T_ivh + 3 cycles.
The items of such a job wait for J0; AAD items are not issued before J0.

Unit-level smoke simulation (models of the scheduler, read DMA, context store and core; not one
of the project's tests): zonal-gateway, 96-bit IV, 16-byte AAD, 64-byte text, a different
context per job, no back-pressure: 7.0 cycles per job with a 20-cycle read latency and 7.9 with
50 cycles (tag bound above); 4 KiB jobs with 32-byte AAD: 5200 items in 5250 cycles (one item
per cycle after the first read latency). With T_ivh = 8: 14 cycles per 64-byte job with a
16-byte inline IV, 19 with a 32-byte and 21 with a 64-byte IV pointer.

Interface timing contracts
==========================

* ``ctx_busy_tags_o`` (the contract of ``ctx.rst``, "Drain after the write"): bit t in cycle X
  is set when the store took tag t's context read before X (the request carries the tag through
  the context request FIFO), the tag was not released before X, and in cycle X - 1
  ``ctx_busy_all_i`` was set or the tag's context equalled ``ctx_busy_query_i`` (registered
  compare). A job counts from its context read, not from its response, so a response that waits
  in the store's register is covered.
* ``hpow``: one set per normal job, in job order, no later than the first hash item.
* ``ivh``: blocks of one IV hash at a time; ``ivh_res_valid_i`` is expected only after the last
  block and before the next IV hash.
* ``jres_done_i`` frees the tag; freeing a tag that is not allocated is an assertion failure.

Checks
======

Concurrent assertions cover every handshake (payload stable while valid and not ready, on the
inputs as well as the outputs), the job FIFO against the context request FIFO, the tag table
(allocate a free tag, release an allocated one, one-hot allocation), the one-hot selects of the
read-request sequencer and the item generator, the read stream against the job (client, tag in
the user field, ``last`` on the expected block, byte counts of the last text block and of the
tag) and the job records (IV length, segment counts, tag length, context range). Elaboration
checks: MaxJobs (4..32, power of two), JobFifoDepth, NumContexts (1..256), GhashLanes (1..8),
DataWidth (64 or 128), user field width.

What was run
============

Lint with the configuration as the parameter Cfg: Verilator ``-Wall``, slang and Yosys
``hierarchy; proc; check -assert`` on a wrapper holding the scheduler, the register file and the
formatter at zonal-gateway, body-controller, the mid-range test configuration, NumQueues = 1 and
NumContexts = 1, clean; slang also at eight corner configurations (NumQueues 1 to 8, NumContexts
1 to 256, PrefetchDepth 1, 2 and 4, MaxJobs 4 to 32, GhashLanes 1 to 8, both bus widths): slang
clean, Verilator ``-Wall`` clean but for two constant comparisons of the fetch count at
PrefetchDepth = 1.
