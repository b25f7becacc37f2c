=====================================
Job formatter (``rtl/fmt``)
=====================================

``jice_fmt`` turns each job of the scheduler and its read data into the crypto core's items: the
J0 block, AAD, text, length and expected-tag blocks with their counters, byte counts, GHASH
powers and flags for a GCM job, and the message blocks (the last one finished with the subkey
K1 or K2) and the expected MAC for an AES-CMAC job. It reads the job's context from the context store, issues the job's IV, AAD,
text and tag reads, computes J0 of IVs other than 96 bits in lent GHASH slots, and owns the job
tags. Ports are those of the architecture specification, section "Unit ports".

References: NIST SP 800-38D, sections 6.2 (inc32), 6.4 (GHASH) and 7.1 (J0, the length block);
NIST SP 800-38B, sections 6.1 (subkeys) and 6.2 (the last block of a message);
"High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications", section on the parallel
GHASH (the tail powers H^n..H that the ``pow`` field selects).

Structure
=========

::

              +----------------------- request side ---------------------------+
   job_i ---->| intake: tag, job record, read record, context number           |
              |   |job FIFO (JobFifoDepth,  |request FIFO (4)  |ctx FIFO       |--> ctx_req
              |   |  RAM)                   |                  |(JobFifoDepth) |
   rseg_i --->|   |                         +-> jice_fmt_rdreq ---------------|--> rd_req
              +---|------------------------------------------------------------+
                  | head                                       ctx_rsp (held by the store)
              +---v------------------------- data side -------------v----------+
   rd_data -->| input FIFO (2) -> jice_fmt_blk                                 |
              |   RD_IV blocks ----------> jice_fmt_iv_hash <-----------+ iv_hash_o --|--> core
              |                  status, key, H |                             |
              |                                 v                     iv_hash_res |<-- core
              |                  jice_fmt_prep (PrepDepth jobs, J0 entries) <-|
              |                                 |                             |
              |   AAD, TEXT, TAG -> data FIFO (16) -> jice_fmt_item ----------|--> items, hpow
              +----------------------------------------------------------------+
   jres_done ---> jice_fmt_tags (free tags, ctx_busy_tags) <-- ctx_req taken (context read)

==================  =============================================================================
Module              Function
==================  =============================================================================
jice_fmt            Intake, the job, request and context request FIFOs, the input and data
                    block FIFOs, block routing by read client, usage policy, interface
                    assertions.
jice_fmt_tags       Job tag table: lowest free tag, release on job result, context of each tag,
                    which tags read their context, registered parallel compare for
                    ``ctx_busy_tags_o``.
jice_fmt_rdreq      Read requests of one job per record, one request per cycle.
jice_fmt_blk        Read words (bus order) to 16-byte blocks (block order, zero past the valid
                    bytes); two words per block at DataWidth 64.
jice_fmt_iv_hash        IV-hash sequencer: takes each job with its context response, decides its
                    status, sends the IV hash of IVs other than 96 bits through ``iv_hash``, pushes
                    the prepared job.
jice_fmt_prep       Prepared-job buffer: PrepDepth jobs with their key material, and the J0
                    results of the hashed ones in hash order.
jice_fmt_item       Item generator: the items of each job, one per cycle; H powers on ``hpow``.
jice_fmt_pkg        Block counts, the block record and the block-count helper.
jice_fmt_types.svh  Job, read-request, prepared-job and key-material records, whose widths
                    follow the configuration, declared in each module from its Cfg. The word
                    mask and power helpers are functions of the modules that use them.
==================  =============================================================================

Parameters of ``jice_fmt`` besides ``Cfg``: JobFifoDepth (default MaxJobs), ReqFifoDepth (4),
RdFifoDepth (2), DataFifoDepth (16). PrepDepth is derived: 4 prepared jobs when four job
records and their key material fit the 4,096-bit flop limit (key, key size and q H powers:
3,940 bits at q = 4, 2,916 at q = 2), else 3 (q = 8: 3,723 bits) or 2.

Request side
============

The intake takes a job when a tag is free and the job FIFO, the request FIFO and the context
request FIFO all have room (``job_ready_o`` depends on registers only). In that cycle it
allocates the lowest free tag and pushes:

* the job record (``fmt_job_t``, about 220 bits) into the job FIFO, a ``jice_ram_fifo`` (32
  entries at zonal-gateway, 7,100 bits: RAM storage behind a three-entry flop output stage; 8
  entries at body-controller stay in flops): tag, status and detail, ``verify``, IV length,
  the inline IV in block order with the bytes past ``iv_len`` cleared, AAD and text lengths and
  their block counts ceil(len/16), tag length;
* for a job with status ST_OK that reads anything, the read record into the request FIFO;
* for a job with status ST_OK, its context number and tag into the context request FIFO
  (``ctx_req_o``; JobFifoDepth entries, a ``jice_ram_fifo`` as it is deeper than 16 at
  zonal-gateway; its 32 x 13 bits stay flops behind ``jice_ram_2p``, which maps only arrays over
  4,096 bits to a macro).

Both RAM FIFOs pass an entry that finds them empty to the output in the next cycle, as a flop
FIFO does; behind others an entry takes three cycles through the RAM while the output stage
streams one entry per cycle, and the IV-hash sequencer takes at most one job per cycle, so the
RAM adds no cycle to a job at the head. They hold JobFifoDepth + 4 entries; the job tags bound
the jobs held to MaxJobs.

``verify`` = DIR and not GMAC. A GMAC job always produces its tag, whatever DIR says (the
programming model writes the tag of every GMAC job); only a decryption reads and checks one, and
a CMAC verify its expected MAC (a CMAC job has the GMAC bit clear). The items carry ``verify`` in
their ``dir`` field. The job record carries ``cmac``; a CMAC job has IV_LEN 0, no AAD and its
message as the text (text segments read as RD_TEXT), so the read-request sequencer issues its
text segments and, for a verify, the expected MAC (RD_TAG, TAG_LEN bytes) like any job.

``jice_fmt_rdreq`` issues each job's requests in a fixed order, one per cycle, from an output
register: IV (client RD_IV, ``iv_len`` bytes at the IV pointer, ``last``; only when IV_LEN > 16),
the AAD segments from the read-segment stream (RD_AAD, ``last`` on the final one), the text
segments (RD_TEXT, ``last`` on the final one), and for ``verify`` the expected tag (RD_TAG,
TAG_LEN bytes at the tag pointer, ``last``). The user field carries the job tag. It takes the
next read record in the cycle it issues the current job's last request, so the requests of
consecutive jobs follow without a gap. A compact job needs two or three requests.

The request side runs ahead of the data side by up to JobFifoDepth jobs (default MaxJobs), so
the reads of the following jobs are in flight while the current job streams; the context
requests of those jobs are answered in order by the context store, which reads one context per
cycle while its responses are taken and keeps up to two responses (its response and skid
registers) while they are not. The IV-hash sequencer takes the responses up to PrepDepth jobs
ahead of the item generator.

Context requests and key installs: the context store never holds a read (context store
specification, "Formatter context reads"): a read of a context being installed returns the old
word before the install's write and the new word after it, and the install waits after its write
for the jobs that read the old word (the tag vector, section "Interface timing contracts").
So a request of a context under install never stops the requests of other contexts behind it in
the context request FIFO, and the formatter needs no per-context queue or reordering: the
requests leave in job order, the responses return in job order, and the jobs stay in order at the
output. Jobs of one context on either side of the write each carry the key word they read (the
prepared-job entries and the AES operand hold a copy per job), so no job mixes two keys.

Assumption on the scheduler: it presents all read segments of a job without waiting for a read.
The read arbiter keeps a stream's segments together until ``last``, so a segment that depended
on a list read behind the formatter's open stream would deadlock.

Data side
=========

The read words pass a two-entry input FIFO (its ready depends on its fill level only) into
``jice_fmt_blk``, which assembles them into blocks (DataWidth 128: one word per block; DataWidth
64: the first word of a block waits in a register, the block leaves with the second word or
alone when the stream ends on the first). Every stream starts on a block boundary, so a block
never mixes streams; a block's ``err`` is the OR of its words' flags. Blocks of client RD_IV go
to ``jice_fmt_iv_hash``; AAD, text and tag blocks go into the data block FIFO (16 blocks) of
``jice_fmt_item``. The read stream carries a job's IV before its data and the next job's IV
behind it, so the data FIFO lets the IV blocks of the following jobs reach the IV-hash sequencer
while the earlier jobs' data wait for their items (it also keeps the cycles of J0 and LEN items
from stopping the read stream, which is shared in order with the scheduler's descriptors).

``jice_fmt_iv_hash`` takes the jobs from the job FIFO head in order, each with its context response
(a job with a scheduler status needs none), when the prepared-job buffer has room. It decides the
job's status (below), and

* for a job that may use its context and has IV_LEN != 12, sends the IV hash blocks on ``iv_hash_o``
  (``raw`` = 0): the IV, zero padded (from the descriptor for up to 16 bytes, else from the RD_IV
  stream), then 0^64 || [len(IV)]_64; block i of n has ``h`` = H^min(q, n - i), ``first`` on the
  first and ``last`` on the length block. The H powers come from the context response, which the
  store holds until the sequencer takes it with the length block. A read error on the IV stream
  gives the job ST_RD_ERR;
* for a job that may not use its context and reads its IV (IV_LEN > 16), drops the RD_IV stream;
* then (in the cycle of the length block, of the last dropped block, or at once for the others)
  pops the job, takes the context response and pushes the prepared job into ``jice_fmt_prep``:
  the job record with its final status, ``hashed`` (J0 comes from the IV hash) and the key
  material (key size, key, H powers; all zero for a job that may not use its context).

So the sequencer works up to PrepDepth jobs ahead of the item generator and several IV hashes
are in the GHASH pipeline at once: a 13-byte IV job needs 3 cycles in the sequencer (decide,
IV block, length block), a 64-byte one 6, a 96-bit one 1. The IV hash results (``iv_hash_res``,
valid only) return in slot order, which is the order of the hashed jobs, into the J0 entries of
``jice_fmt_prep``; every hashed job holds a prepared-job entry from before its first block, so
the results never find the J0 entries full (assertion).

An AES-CMAC job has no IV: the sequencer pushes it in the cycle it and its context response are
present, as a 96-bit-IV job, with its subkey in place of the H powers (key material ``hpow[0]``,
the other powers zero): K1 = dbl(L) when the message's last block is complete (TEXT_LEN > 0 and
TEXT_LEN mod 16 = 0), else K2 = dbl(K1), with L = E(K, 0^128) = H^1 of the context response and
dbl(x) = (x << 1) XOR (0x87 if the most significant bit of x is set), x in block order (NIST SP
800-38B, section 6.1). The two shift-and-XOR steps and the select sit between the response
register and the prepared-job entry (a few gate levels). A job that may not use its context
gets a zero subkey with the rest of its zero key material.

Status of a job with status ST_OK from the scheduler, first that applies: ST_CTX_ERR when the
context response has ``ecc_error`` (an uncorrectable error in the context word: its control
bits, ``installed`` and the policy cannot be trusted), ST_NO_KEY when the context is not
installed, ST_POLICY when its usage policy forbids the job, ST_RD_ERR when a word of the IV
stream had a read error (later items add ST_RD_ERR for errors on the data, below). With the
first three the job "may not use its context": no key, no H, no IV hash. For the completion
the programming model's precedence list holds ST_CTX_ERR between the list checks and ST_NO_KEY:
descriptor fetch error, descriptor fields, lists, context error, no key, policy, read error,
write error, tag mismatch.

``jice_fmt_item`` starts a job when the prepared-job buffer's head is valid, its J0 is ready
(``hashed``: the J0 head entry is valid; else J0 = IV || 0^31 || 1 from the record) and the
previous job's H powers have left. In that cycle it pops the job (and its J0), loads the key and
J0 into the AES operand register and the H powers into the ``hpow`` register. The AES operand
(key and counter) is zeroed when the job's last item is taken (unless the next J0 loads another
in that cycle), the ``hpow`` register when the core takes the powers.

Usage policy (``ctx_rsp_policy_i``, checked against the job at the job FIFO head, programming
model status ST_POLICY): the job is allowed when ``allow_lookaside`` is set, the bit of its queue
in ``queues`` is set, its direction is allowed (``allow_decrypt`` for a decryption that verifies a
tag or a CMAC verify, ``allow_encrypt`` for an encryption, a GMAC job or a CMAC generate), its
mode is allowed (a CMAC job: ``allow_cmac``; a GCM or GMAC job: ``deny_gcm`` clear) and, for a
GCM job on a ``gmac_only`` context, it has no text. A job with a key and a forbidden use runs like a job without a key, with status ST_POLICY.
The check takes the policy of the job at the job FIFO head, whose response the store holds.

Key material
============

Every formatter register that can hold key or H material (J0 of an IV other than 96 bits and
the counters from it are GHASH values under H, so they count as H material), with its
hierarchical name under ``u_fmt`` in ``jice_top``, and when it lets go:

=================================  ===========================================================
Register                           Holds; cleared
=================================  ===========================================================
``u_iv_hash.iv_hash_h_q``                  H power of the lent IV-hash slot; zeroed when the core
                                   takes the slot, and on ``key_purge_i`` while no slot waits
``u_prep.g_entry[i].key_q``        key size, key and H powers (a CMAC job: its subkey in
                                   place of H) of prepared job i; zeroed when
                                   the job leaves with its first item, and on ``key_purge_i``
                                   while the entry is free
``u_prep.g_entry[i].j0_q``         J0 of a hashed job; zeroed when its job leaves, and on
                                   ``key_purge_i`` while the entry is free
``u_item.key_q``,                  the AES operand's key and key size; zeroed when the job's last
``u_item.key_size_q``              item is taken (unless the next J0 loads another), and on
                                   ``key_purge_i`` while no job's item holds them (no job
                                   started, output register empty)
``u_item.ctr_q``                   J0 and the counters of the job; cleared with the key
``u_item.subkey_q``                the CMAC subkey (K1 or K2) of the job's last block; loaded
                                   with a CMAC job's first item (zero for a GCM job), cleared
                                   with the key
``u_item.hpow_q``                  the job's H powers; zeroed when the core takes them, and on
                                   ``key_purge_i`` while no set waits
=================================  ===========================================================

``key_purge_i`` is the context store's one-cycle pulse at the end of every install and zeroize
(context store specification, section "Drain after the write"): registers that hold valid work
at that moment belong to jobs of other contexts or to jobs that read the context after the write
(the store's drain has waited for the others) and are left alone. Not key material: the job
FIFO (IVs, lengths), the data block FIFO and the item register (AAD, text, expected tags), the
lent slot's block register ``u_iv_hash.iv_hash_x_q`` (IV and length blocks). The context store's
response register (key and H of the job at the job FIFO head) is the store's and is zeroed when
the formatter takes it. Nothing holding key material is in a RAM. The formatter keeps no key or
H for reuse between jobs: every job carries the copy its own context read returned, so the purge
finds at most the registers above while they are idle.

Item contract
=============

Every item carries ``job`` (tag), ``dir`` (``verify``), ``tag_len`` and ``status``; every item
of a normal job carries the job's key and key size in ``aes_op_o`` (they change only with a
job's first item: J0, or the first CMAC item of a CMAC job).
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
CMAC       AES-CMAC message block i of n (n = ceil(TEXT_LEN/16), 1 for the empty message), in
           block order: M_i as read (zero past its bytes) for i < n; the last block M_n XOR K1
           when complete, else (M_n with the byte 0x80 after its last byte, zeros after it)
           XOR K2. ``nbytes`` = message bytes in the block (16, or TEXT_LEN mod 16 on a
           partial last block, 0 for the empty message); ``hash_first`` on the first,
           ``hash_last`` on the last block (whose cipher output is the MAC), ``job_last`` on
           the last block of a generate; ``aes_op`` key and key size of the job on every
           block, ``ctr`` zero; ``pow`` 0. A verify follows with TAG (the expected MAC,
           TAG_LEN bytes, zero past them; ``job_last``). No J0, AAD, TEXT or LEN item and no
           H-power set.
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
but its policy forbids the job, ST_CTX_ERR when the context word had an uncorrectable error),
with a zero key and zero powers; the crypto core writes zero output blocks for items with an
error status and the tag unit reports the status.
``jice_fmt_iv_hash`` drops the IV stream of such a job (J0 is not needed).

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
RD_TEXT, RD_TAG (12 bytes). IV hash on ``iv_hash``: IV bytes 0..15 with h = H^3 (first), IV bytes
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

AES-CMAC generate, 40-byte message, 4-byte MAC: CMAC M_1 (h/f), CMAC M_2, CMAC (M_3 || 0x80 ||
0^56) XOR K2 (nbytes 8, h/l, j/l); reads: RD_TEXT (40 bytes). A 16-byte message: one item,
M_1 XOR K1 (h/f, h/l, j/l). The empty message: one item, (0x80 || 0^120) XOR K2 (nbytes 0,
h/f, h/l, j/l), no read. A CMAC verify of a 32-byte message with an 8-byte MAC: CMAC M_1
(h/f), CMAC M_2 XOR K1 (h/l), TAG (T_0..T_7 || 0^64, j/l); reads RD_TEXT, RD_TAG.

At q = 2 (body-controller) the target job's powers are 2, 2, 2, 2, 2, 1.

ST_MALFORMED or ST_DESC_RD_ERR from the scheduler: one END item with that status and detail;
no context read and no read request.

Context without a key: the job's reads are issued; J0, AAD, TEXT, LEN (and TAG) items as for a
normal job, each with status ST_NO_KEY; a long IV stream is dropped. Likewise with ST_CTX_ERR
for a context response with ``ecc_error`` (whatever its ``installed`` bit and policy say), and
with ST_POLICY.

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

Latencies: job in to first item (96-bit IV) 3 cycles when its context response is waiting, 5
with the context store's 2-cycle read (job FIFO, IV-hash sequencer, prepared-job buffer, item
register); read request 1 cycle after its record reaches the head; read word to item 3 cycles
(input FIFO, data block FIFO, item register). A 13-byte IV job alone: its J0 item follows the
IV-hash sequencer's push by about L + 5 cycles (lent-slot register, the core's arbiter and
spill register, GHASH L + 1, J0 entry).

One item per cycle: the item generator issues one item in every cycle in which its input is
present and ``item_ready_i`` (or the empty output register) allows, and the first item of the
next job follows the last item of the current job in the next cycle (a CMAC job opens with its
first message block, so a 16-byte CMAC generate is one item and one cycle, with the key of the
job loaded into the AES operand in the same cycle): the next job waits at the
head of the prepared-job buffer (the IV-hash sequencer took its context response and sent its
IV hash ahead of time), J0 of a 96-bit IV is formed from the record without delay, and the
previous H powers have been taken. Items per job: 1 + ceil(A/16) + ceil(C/16) + 1, plus 1 for a
decryption. The request side issues one read request per cycle (two for a compact job) and one
context request per cycle, far above the item rate for the target jobs.

Job tags: a tag is held from the intake (its read requests carry it) until the job result
leaves the crypto core, T_tag = read latency to the job's first data + items + core latency
(AES pipeline and tag unit). The job rate is bounded by MaxJobs / T_tag. With a 50-cycle read
latency and a 60-cycle core latency, 16 tags give about 7.7 cycles per 64-byte job: within the
10-cycle target, but not 7. At DataWidth 64 (body-controller) a block takes two bus words and
8 tags bound such jobs to about 16 cycles.

IVs other than 96 bits: the IV-hash sequencer runs up to PrepDepth jobs ahead of the item
generator, so the IV hashes of the following jobs are in the GHASH pipeline while the current
job streams, and a job's J0 is ready when its turn comes whenever the sequencer is at least
about L + 5 cycles ahead (two jobs of the target size). The sequencer needs 3 cycles per job
with an inline IV other than 96 bits (decide, IV block, length block) and ceil(IV_LEN / 16) + 2
for an IV read through its pointer (6 for 64 bytes); it holds the job's context response
meanwhile, and the store's next response is valid 3 cycles after one is taken, so it sustains
one such job per 5 (inline IV) to 8 (64-byte IV) cycles, and a 96-bit job per 3: below the item
rate of the target-size jobs (8 items). What bounds the rate of the
target-size jobs is shared with the 96-bit jobs: the read channel and the multiplier. Per
64-byte job with 16 bytes of AAD, the R channel carries 9 beats (4 descriptor, 1 AAD, 4 text)
plus ceil(IV_LEN / 16) for an IV read through its pointer (one more read burst per job), and
the multiplier takes 6 data blocks plus the IV hash's ceil(IV_LEN / 16) + 1 lent slots. A
13-byte IV: 9 beats and 8 multiplier slots per job, the bound of a 96-bit job; a 64-byte IV:
13 beats and 11 slots, so the read channel bounds it to 13 cycles per job.

Measured by ``make perf`` (``top_perf``, zonal-gateway, 50-cycle reads, 8 queues of 40 jobs of
one context, steady state between completions; INFO lines, the requirements give no target for
these shapes): ``iv12_64b_cycles_per_job`` 9.208, ``iv13_64b_cycles_per_job`` 9.232,
``iv64_64b_cycles_per_job`` 13.019 cycles per job.

Interface timing contracts
==========================

* ``ctx_busy_tags_o`` (the contract of the context store specification, section "Drain after
  the write"): bit t in cycle X is set when the store took tag t's context read before X (the
  request carries the tag through the context request FIFO), the tag was not released before X,
  and in cycle X - 1 ``ctx_busy_all_i`` was set or the tag's context equalled
  ``ctx_busy_query_i`` (registered compare). A job counts from its context read, not from its
  response, so a response that waits in the store's register is covered.
* ``hpow``: one set per normal job, in job order, no later than the first hash item.
* ``iv_hash``: the blocks of each IV hash in order, ``first`` to ``last``, hashes back to back
  (a hash may start in the cycle after the previous one's last block); ``iv_hash_res_valid_i``
  returns one result per hash in the order the hashes were sent, at most PrepDepth outstanding.
  GHASH keeps the IV lanes apart per hash (its single IV accumulator set is written by the next
  hash only after the previous one is combined: GHASH unit specification, section "Accumulator
  sets").
* ``jres_done_i`` frees the tag; freeing a tag that is not allocated is an assertion failure.

Checks
======

Concurrent assertions cover every handshake (payload stable while valid and not ready, on the
inputs as well as the outputs), the CMAC items (a CMAC job never hashed by the IV-hash
sequencer, no H-power set for it, its message blocks from RD_TEXT with ``last`` and the byte
count of the message's last block, zero key and subkey for a job that may not use its context,
key and subkey zeroed after the job's last item), the CMAC fields of the job records (no IV, no
AAD, GMAC clear, MAC length 1..16), the job FIFO against the context request FIFO, the prepared-job
buffer (push only with room into a free entry, pop only a valid entry, a hashed job only with its
J0, a J0 result only into a free entry, no more J0 entries than jobs), zero key material for a
job that may not use its context (at the push and in the AES operand and ``hpow`` registers), the
key zeroed after a job's last item and the lent-slot power after its slot, the tag table
(allocate a free tag, release an allocated one, one-hot allocation), the one-hot selects of the
read-request sequencer and the item generator, the read stream against the job (client, tag in
the user field, ``last`` on the expected block, byte counts of the last text block and of the
tag) and the job records (IV length, segment counts, tag length, context range). Elaboration
checks: MaxJobs (4..32, power of two), JobFifoDepth, RdFifoDepth, DataFifoDepth, PrepDepth,
NumContexts (1..256), GhashLanes (1..8), DataWidth (64 or 128), user field width.

Clock gates
===========

Each wide datapath bank whose enable is a valid or load condition has its own
``jice_clk_gate`` (``test_en_i`` opens them all): the item register (load: an item is made), the
AES operand's counter and key banks, the ``hpow`` register, the lent slot's block and power
registers, per prepared-job entry the record, key material and J0 banks, the read-request
sequencer's job and request registers, the block assembler's lower half (DataWidth 64), and the
entries of the input and data block FIFOs (clock-gated ``jice_fifo``). The enables are the
handshakes
and load conditions of the cycle, from registers and shallow logic. The control state (phases,
counters, valid bits, pointers) stays on ``clk_i`` with reset. The item generator's job
registers (tag, verify, tag length, AAD and text lengths: 43 bits at zonal-gateway) have their
own gate too; the tag table's context numbers (8 bits per tag, loaded at allocation) keep
enables. The flop output stages of the job FIFO and the context request FIFO (and the whole job
FIFO at body-controller, where it is built of flops) are ``jice_ram_fifo``'s ``jice_fifo``
entries: enables without a clock gate (common cells).

What was run
============

On this RTL: Verilator ``-Wall`` and slang (``-Winferred-latch``) on the tops of ``make lint``
(``jice_top`` at zonal-gateway and the wrapper with a zonal-gateway, a body-controller and a
mid-range engine), clean; Yosys ``read_slang``, ``hierarchy``, ``proc``, ``check -assert`` on
``jice_top`` (the first top of ``make elab``), clean; slang and Verilator ``-Wall`` on the
formatter alone at three corner configurations (q = 8 with MaxJobs 4, one queue, one context
and DataWidth 64, so PrepDepth 3; q = 1 with MaxJobs 32 and 256 contexts; q = 8 at DataWidth
128 with MaxJobs 16), clean but for the open ports of the stand-alone instances; Verible's
format check on every formatter file.
Top-level tests (``make test`` runs them), all passed: ``top_smoke``, ``top_directed``,
``top_random``, ``top_vectors``, ``top_keys_policy``, ``top_keys_ecc``, ``top_keys_zeroize``,
``top_keys_rotate``, ``top_perf``, and at body-controller ``top_smoke_bc``, ``top_directed_bc``,
``top_random_bc``, ``top_keys_policy_bc``, ``top_keys_ecc_bc``, at the mid-range
configuration ``top_smoke_mid``, ``top_directed_mid``, and with the ASAP7 macro and clock-gate
models (the job FIFO's RAM on the register-file macro models)
``top_smoke_macro``, ``top_random_macro``.
``make perf`` (``top_perf``) gave the look-aside targets as met: 0.969 output beats per cycle on
4 KiB AES-256 jobs (``aes256_4k_output_beats_per_cycle``, target 0.92) and 9.266 cycles per
64-byte job with the key changing on every job, queue weights 1 to 4, encryptions
(``key_change_weights1to4_encrypt_cycles_per_job``, target 10).
On the RTL with the AES-CMAC items, subkeys and policy modes: the unit testbench
``dv/unit/fmt`` (zonal-gateway) and ``dv/unit/fmt_bc`` (body-controller) passed (on the RTL
before its assertions were reworded and formatted, no logic change): 1,040 jobs
each, the eight AES-128 and AES-256 MACs of NIST SP 800-38B, Appendix D, matched by chaining
the CMAC items through the reference AES, and every other CMAC job with ST_OK matched the MAC
computed from the specification; back to back with the key changing on every job (one verify in
four), 1.251 cycles per 16-byte CMAC job and 4.266 per 64-byte job at zonal-gateway (bounds 1.5
and 4.5: one item per cycle); at body-controller the bounds 3.0 and 9.0 (two read words per
block) held, the figures were not printed legibly in that run. Two faults applied to copies of the RTL (K1 and K2 swapped; the CMAC
list check reading the ignored output pointer, in the decode) were caught by ``fmt_zgw`` and
``sched_decode_zgw``. ``make lint`` and ``make elab`` clean. The top-level tests listed in the
scheduler document's "What was run" for this change passed with GCM traffic; no top-level test
sends a CMAC job (the crypto core's chaining unit and the reference model's CMAC are not on
this RTL).
Not run on this RTL: Yosys on the multi-configuration wrapper of the formatter alone, the
mutants, coverage and synthesis of the formatter; ``top_perf`` (the GCM figures above are from
the RTL before the CMAC items).

On the RTL with the chaining unit's block pool (the formatter unchanged; the CMAC chaining
unit document, "What was run"): the formatter sends each CMAC message whole, one block per
cycle as the read data arrives, and the chaining unit takes every block while its pool has a
free entry, so a long CMAC message no longer stops the item stream for its chain time (before
the pool, a message of more than four blocks held the stream at one block per AES latency).
``top_cmac_random`` and ``top_cmac_random_bc`` passed with the pool (the CMAC chaining unit document,
"What was run"). The formatter's unit tests were not rerun (no formatter file changed).
