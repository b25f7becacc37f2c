=================
Programming model
=================

Rings and doorbells
===================

Each queue has a descriptor ring of 2^RING_SIZE 64-byte descriptors at DBASE and a completion
ring of the same number of 16-byte records at CBASE. Software writes descriptors at slots
PROD mod size onwards and then writes the new PROD (the doorbell). The engine takes descriptors
from CONS up to PROD, prefetching up to four per queue in one burst, and writes the completion
of descriptor index i to completion slot i mod size, then advances CPL. Completions of one queue
are written in descriptor order and only after every data and tag write of the job is
acknowledged. Queues are served by weighted round robin: a queue with WEIGHT w starts up to w
jobs before the next queue with work.

The engine enforces the ring rules (register map, "Access details"); each refused write ends
with PSLVERR, which the CPU reports as a bus error on its store, and changes nothing:

* PROD at most the ring size ahead of the completions whose record write the engine has
  started. That count is at least CPL and covers every record software can read: a record is
  in memory, and software takes it by PHASE, before its B response moves CPL, and a slot may be
  posted into again as soon as its completion was taken (the engine read the slot's previous
  descriptor before that job ran). A doorbell that would overrun the ring (software posting
  into slots whose completions it has not taken) is refused and PROD keeps its value, so the
  engine never runs a stale descriptor; software that posts only into slots whose completions
  it has taken, and rings no doorbell while a flush is pending, has no doorbell refused. On a
  queue that is not disabled and idle PROD only moves forward.
* Ring registers only on an idle queue: disabled, Q_STATUS.BUSY clear and CPL equal to PROD.
  To move a ring, disable the queue, flush it, wait for FLUSHED, then write the ring registers.
* No ENABLE = 1 and no doorbell while a flush is pending: a flush ends with CONS and CPL at the
  PROD of its start; software waits for Q_STATUS.FLUSHED before it enables the queue again and
  posts.

Flush and the dropped range. A flush writes no record for the descriptors it drops. When
FLUSHED is set, CPL equals PROD; the records written are those of a prefix of the descriptors
from the last completion software took: software takes them by PHASE, and the descriptors
from the first slot without a new PHASE up to PROD - 1 were dropped, to be resubmitted or
failed by software (the driver's ``jice_queue_flush`` returns this range; a failed record write
in the prefix, reported by ERR_INFO, ends the prefix early). Before it posts into those slots
again (after it enables the queue), software writes the slot of every index i of the range
with PHASE = NOT bit RING_SIZE of i, the PHASE of i's own record: the slot still holds the
PHASE of the lap before, which is the PHASE the record of i + 2^RING_SIZE will carry, so it
would read as that record's completion before the engine has written it (``jice_queue_flush``
writes them).

Descriptor (64 bytes, little-endian 64-bit words)
=================================================

A descriptor describes an AES-GCM job (encryption, decryption or GMAC) or, with CMAC set, an
AES-CMAC job (section "AES-CMAC jobs" below). The table gives the GCM meaning; the CMAC meaning
of each field is in that section.

====  ========  ===============================================================================
Word  Bits      Field
====  ========  ===============================================================================
0     7:0       CTX: context number (< NumContexts)
0     8         DIR: 0 encrypt, 1 decrypt (CMAC: 0 generate, 1 verify)
0     9         GMAC: authenticate the AAD only; TEXT_LEN must be 0; the tag is written and
                DIR is ignored (a GMAC check is a decryption with TEXT_LEN 0). Must be 0 with
                CMAC.
0     10        GATHER: 0 compact (words 2 to 4 are buffer pointers), 1 lists (words 2 to 4
                point to gather and scatter lists)
0     11        IRQ: raise IRQ_STATUS.CPL of the queue on completion
0     12        CMAC: 1 an AES-CMAC job (NIST SP 800-38B), 0 an AES-GCM or GMAC job
0     20:16     TAG_LEN: bytes, 4, 8, 12, 13, 14, 15 or 16 (CMAC: the MAC length, 1..16)
0     30:24     IV_LEN: bytes, 1..64 (CMAC: must be 0)
0     47:32     AAD_LEN: bytes, 0..65535 (CMAC: must be 0)
0     63:48     TEXT_LEN: bytes, 0..65535 (CMAC: the message length)
1     31:0      COOKIE: copied into the completion record
2     63:0      AAD pointer, or AAD gather list pointer (16-byte aligned)
3     63:0      text pointer, or text gather list pointer
4     63:0      output pointer, or output scatter list pointer
5     63:0      tag pointer: encryption and GMAC write TAG_LEN bytes here; decryption reads the
                expected tag from here
6, 7  127:0     IV bytes 0..15 (byte 0 at the lowest address) when IV_LEN <= 16; otherwise
                word 6 is the IV pointer and word 7 is reserved
====  ========  ===============================================================================

Reserved bits (word 0 bits 15:13, 23:21 and 31, word 1 bits 63:32, word 7 when IV_LEN > 16 on a
GCM job) must be zero. Pointers may have any byte alignment (list pointers excepted) and must
have no bit set at or above AddrWidth.

A list entry is 16 bytes: bytes 0..7 the pointer, bytes 8..9 the length (1..65535), bytes
10..15 reserved. A list has as many entries as it takes for the lengths to sum to AAD_LEN,
TEXT_LEN (or TEXT_LEN for the scatter list), at most eight. A zero length (an empty buffer)
has no list: its pointer is ignored.

AES-CMAC jobs
=============

With CMAC (word 0 bit 12) set, the descriptor asks for the AES-CMAC of NIST SP 800-38B
(section 6.2, MAC generation; section 6.3, MAC verification) of a message under the context's
key (AES-128, -192 or -256, as installed). The fields:

==========  =====================================================================================
Field       CMAC meaning
==========  =====================================================================================
CTX         the context whose key is used; its usage policy must allow CMAC (below)
DIR         0 generate: the engine writes the MAC; 1 verify: the engine compares the MAC
GMAC        must be 0 (detail MAL_CMAC_GMAC)
GATHER      0: word 3 is the message pointer; 1: word 3 is the message gather list pointer
            (16-byte aligned, at most eight entries summing to TEXT_LEN)
IRQ         as for GCM
TAG_LEN     the MAC length Tlen/8 in bytes, 1..16 (detail MAL_MAC_LEN for 0 and 17..31)
IV_LEN      must be 0 (detail MAL_CMAC_IV)
AAD_LEN     must be 0 (detail MAL_CMAC_AAD)
TEXT_LEN    the message length in bytes, 0..65535; 0 is the empty message, which reads nothing
COOKIE      as for GCM
word 2      ignored (no AAD)
word 3      message pointer or message gather list pointer (used when TEXT_LEN > 0)
word 4      ignored: a CMAC job writes no output
word 5      MAC pointer: generate writes TAG_LEN bytes here; verify reads the expected MAC of
            TAG_LEN bytes from here and writes nothing
words 6, 7  ignored (no IV)
==========  =====================================================================================

The MAC is the first TAG_LEN bytes (the most significant Tlen bits, MSB_Tlen of SP 800-38B) of
the final CBC-MAC block, byte 0 at the lowest address of the MAC buffer. SP 800-38B recommends
a MAC of at least 64 bits (Appendix A); the engine accepts 1 to 16 bytes and leaves the choice
to software. Verification compares the first TAG_LEN bytes of the computed MAC with the
expected MAC in constant time and ends the job with ST_OK (equal) or ST_AUTH_FAIL.

Subkeys (SP 800-38B, section 6.1): L = E(K, 0^128) is the hash subkey H that every install
computes for GCM, so the context's H is L; K1 = (L << 1) XOR (R if the most significant bit
of L is 1, else 0) and K2 = (K1 << 1) XOR (R if the most significant bit of K1 is 1, else 0),
with R = 0^120 || 10000111 (0x87) and the block in SP 800-38B bit order (byte 0 most
significant). The engine derives K1 and K2 from H for each job as its blocks are formatted; it
stores them nowhere, no register returns them, and the key purge after every install and
zeroize clears them with the other idle copies of key and H ("Key-load port" below).

Message blocks (SP 800-38B, section 6.2, steps 3 to 6): n = ceil(TEXT_LEN / 16), or 1 for the
empty message; blocks M_1..M_(n-1) are taken as they are; the last block M_n is XORed with K1
when it is complete (TEXT_LEN > 0 and TEXT_LEN mod 16 = 0), else padded with a single 1 bit and
zeros to 16 bytes (the byte 0x80 after the message's last byte, then zero bytes) and XORed with
K2. C_0 = 0^128, C_i = E(K, C_(i-1) XOR M_i), and the MAC is MSB_Tlen(C_n).

A CMAC job reads only the message (and, to verify, the expected MAC); it writes only the MAC
(generate) and the completion record. Completions of CMAC and GCM jobs of one queue are written
in descriptor order. The inline port does not run CMAC.

Completion record (16 bytes)
============================

====  ========  ===============================================================================
Word  Bits      Field
====  ========  ===============================================================================
0     7:0       STATUS (below)
0     15:8      DETAIL: reason of ST_MALFORMED
0     23:16     QUEUE
0     24        PHASE: NOT bit RING_SIZE of IDX: 1 on the first pass of the ring (indices 0 to
                2^RING_SIZE - 1), 0 on the second, flipped on every wrap of the ring
0     47:32     IDX: descriptor index
1     31:0      COOKIE
====  ========  ===============================================================================

Bits not listed (word 0 bits 31:25 and 63:48, word 1 bits 63:32) are written as zero.

The record is one 16-byte write, made only after every data and tag write of its job was
acknowledged; the records of a queue are written in index order. Software finds completions by
the PHASE bit, without a register read: the record of index i is complete when its PHASE equals
NOT bit RING_SIZE of i. Before it enables a queue, software writes every completion slot with
the opposite PHASE of the next record it takes (for CPL = c, the slot of index i, c <= i <
c + 2^RING_SIZE, holds PHASE = bit RING_SIZE of i; a zero-filled ring is right when c is a
multiple of 2^(RING_SIZE+1), as after reset). Since 2^16 is a multiple of 2^(RING_SIZE+1), the
phase runs on across the wrap of the 16-bit indices. Software reads the record with one access
(or reads word 0 first and orders the other reads after it with a read barrier), and orders its
reads of the job's output after the record (on AArch64 a DMB LD, with cache invalidation where
the engine is not coherent).

Q_CPL counts a completion after the B response of its record write, so every completion that
Q_CPL counts has its record in memory, except one whose record write failed: that job's slot
keeps its old content, IRQ_STATUS.ERR is set and ERR_INFO reports ST_WR_ERR with its queue and
index. Software that sees ERR reads Q_CPL and takes the counted slots without a new PHASE as
failed record writes (the driver's ``jice_take_lost``). Before it posts into such a slot
again, software writes it with PHASE = NOT bit RING_SIZE of its index i, the PHASE of i's own
record: the old content carries the PHASE of i - 2^RING_SIZE, which is the PHASE of
i + 2^RING_SIZE, so the slot would otherwise read as the next lap's completion before the
engine has written it (``jice_take_lost`` writes it). The same holds for every slot that the
engine passes over without a record: the dropped range of a flush (section "Rings and
doorbells", paragraph "Flush and the dropped range").

Status codes
============

====  ===============  ==========================================================================
Code  Name             Meaning
====  ===============  ==========================================================================
0x00  ST_OK            Done. Encryption and GMAC: output and tag written. Decryption: tag matched.
                       CMAC generate: MAC written. CMAC verify: MAC matched.
0x01  ST_AUTH_FAIL     Decryption: tag mismatch. The output buffer holds unauthenticated
                       plaintext and must be discarded. CMAC verify: MAC mismatch.
0x02  ST_RD_ERR        SLVERR or DECERR on an IV, AAD, text (message), expected-tag (expected
                       MAC) or list read.
0x03  ST_WR_ERR        SLVERR or DECERR on an output, tag or MAC write.
0x04  ST_MALFORMED     A field outside the specification; DETAIL (below).
0x05  ST_NO_KEY        The context holds no key.
0x06  ST_DESC_RD_ERR   SLVERR or DECERR on the descriptor fetch.
0x07  ST_POLICY        The context's usage policy forbids the job: look-aside use not allowed
                       (``allow_lookaside``), the queue's bit of ``queues`` clear, the direction
                       not allowed (encryption, GMAC and CMAC generate: ``allow_encrypt``;
                       decryption and CMAC verify: ``allow_decrypt``), the mode not allowed (a
                       CMAC job without ``allow_cmac``; a GCM or GMAC job with ``deny_gcm``), or
                       a GCM job with text on a ``gmac_only`` context. The job does no crypto
                       work: no key is used, nothing is authenticated.
0x08  ST_CTX_ERR       The context's key word had an uncorrectable (double-bit) ECC error when
                       the job read it. The job does no crypto work and uses no key; the
                       context stays corrupt until it is installed or zeroized again, and
                       ``IRQ_STATUS.CTX_ECC`` is set.
====  ===============  ==========================================================================

DETAIL codes of ST_MALFORMED:

====  ===============  ==========================================================================
Code  Name             Meaning
====  ===============  ==========================================================================
0x01  MAL_RESERVED     A reserved bit is set.
0x02  MAL_IV_LEN       GCM: IV_LEN outside 1..64.
0x03  MAL_TAG_LEN      GCM: TAG_LEN not 4, 8, 12, 13, 14, 15 or 16.
0x04  MAL_CTX          CTX not below NumContexts.
0x05  MAL_GMAC_TEXT    GMAC with TEXT_LEN > 0.
0x06  MAL_ADDR         A pointer in use with a bit at or above AddrWidth.
0x07  MAL_LIST         A list pointer not 16-byte aligned; a list of over eight entries, with a
                       zero-length entry or with a length sum past the field.
0x08  MAL_CMAC_AAD     CMAC: AAD_LEN > 0.
0x09  MAL_CMAC_IV      CMAC: IV_LEN > 0.
0x0A  MAL_MAC_LEN      CMAC: TAG_LEN 0 or over 16.
0x0B  MAL_CMAC_GMAC    CMAC with the GMAC bit set.
====  ===============  ==========================================================================

A GCM job is checked for codes 1 to 7, a CMAC job for codes 1, 4, 6, 7 and 8 to 11 (the GCM
checks of IV_LEN, TAG_LEN and GMAC do not apply to it).

With any status other than ST_OK the output buffer content is undefined, and no tag is written
(the tag is written only after every output write of the job was acknowledged without error;
with ST_WR_ERR from the tag write itself, the tag buffer may hold part of the tag). A CMAC
generate job writes its MAC only with ST_OK (it has no output writes); with ST_WR_ERR from the
MAC write the MAC buffer may hold part of the MAC. A CMAC verify job writes only its completion.
A failing job ends alone; the engine takes the next descriptor.

When several errors apply, the completion carries the first in this order:

1. descriptor fetch error (ST_DESC_RD_ERR; the cookie field of the record is then zero);
2. descriptor fields (ST_MALFORMED), the lowest detail code first: 1 reserved bit, 2 IV length,
   3 tag length, 4 context number, 5 GMAC with text, 6 a pointer in use with bits at or above
   AddrWidth (GCM: AAD when AAD_LEN > 0, text and output when TEXT_LEN > 0, the tag always, the
   IV when IV_LEN > 16; CMAC: the message pointer when TEXT_LEN > 0 and the MAC pointer always),
   7 a list pointer in use that is not 16-byte aligned (CMAC: the message list when TEXT_LEN >
   0), 8 CMAC with AAD_LEN > 0, 9 CMAC with IV_LEN > 0, 10 CMAC with a MAC length of 0 or over
   16, 11 CMAC with GMAC;
3. lists (gather form), AAD then text then output list, entries in order (CMAC: the message
   list only): a read error gives ST_RD_ERR; a zero length, a ninth entry or a length sum past
   the field gives detail 7; an entry pointer with bits at or above AddrWidth gives detail 6;
   reserved bytes of entries are ignored;
4. an uncorrectable error in the context's key word (ST_CTX_ERR);
5. a context without a key (ST_NO_KEY);
6. a usage policy that forbids the job (ST_POLICY);
7. a read error on the IV, AAD, text (message) or expected tag (expected MAC) (ST_RD_ERR);
8. a write error on the output, the tag or the MAC (ST_WR_ERR);
9. a tag mismatch of a decryption, a MAC mismatch of a CMAC verify (ST_AUTH_FAIL).

Key-load port
=============

Core clock domain, valid/ready request and response, one operation at a time; responses come in
request order. A request carries:

==============  ======  ========================================================================
Field           Bits    Meaning
==============  ======  ========================================================================
OP              3       KL_INSTALL (0), KL_ZERO_ONE (1), KL_ZERO_ALL (2), KL_SET_TX_PN (3),
                        KL_SET_RX_PN (4), KL_READ_PN (5); 6 and 7 are refused (KLR_BAD_OP)
CTX             8       context number
KEY_SIZE        2       KEY_128 (0), KEY_192 (1), KEY_256 (2)
KEY             256     key, block order from bit 255 (AES-128 uses 255:128, AES-192 255:64)
XPN             1       install: cipher suite of the inline port. 0: GCM-AES-128/192/256, 32-bit
                        PN, IV = SCI || PN. 1: GCM-AES-XPN-128/192/256 (IEEE 802.1AE-2018),
                        64-bit PN, IV = (SSCI || PN) XOR SALT
SCI             64      install, XPN = 0: secure channel identifier (IV = SCI || PN)
SSCI            32      install, XPN = 1: short secure channel identifier
SALT            96      install, XPN = 1: the security association's 96-bit salt
REPLAY_WINDOW   32      install: replay window of the inline port, 0 = strict order; with
                        XPN = 1 at most 2^30 (the standard's maximum for extended PNs)
NEXT_PN         64      install: the initial PN (0 counts as 1): transmit next PN, and receive
                        state as if the last frame had been PN - 1 (below). KL_SET_TX_PN: the
                        transmit next PN to set. KL_SET_RX_PN: the lowest acceptable PN to
                        set. With XPN = 0 (install) or on a context installed with XPN = 0
                        (set), a value of 2^32 or more is refused (KLR_BAD_PN)
POLICY          15      install: usage policy (``jice_policy_t``, bits below): ``allow_encrypt``,
                        ``allow_decrypt``, ``allow_lookaside``, ``allow_inline``, ``gmac_only``,
                        ``queues`` (8 bits, a bit per look-aside queue), ``allow_cmac`` and
                        ``deny_gcm``
==============  ======  ========================================================================

The zeroize operations use OP and CTX only; the PN operations use OP, CTX and (the two sets)
NEXT_PN. The cipher suite, SCI, SSCI, salt, window, initial PN and policy reach the engine only
through this port; no register sets or returns them, nor any key or H bit. SCI is ignored with
XPN = 1, SSCI and SALT with XPN = 0. SSCI and salt are key material: they are installed with the
key, kept in the key word (as the 96-bit IV base, "Context store", section "Context word
layout") and cleared by every zeroize and by the next install like the key; the PN operations
never return them.

POLICY, from bit 0 (the fields of ``jice_policy_t`` from its least significant end):

=====  ===================  ===================================================================
Bits   Field                Meaning
=====  ===================  ===================================================================
0      ``allow_encrypt``    look-aside encryption, GMAC and CMAC generate; inline protect
1      ``allow_decrypt``    look-aside decryption and CMAC verify; inline validate
2      ``allow_lookaside``  look-aside jobs may use the context
3      ``allow_inline``     inline frames may use the context
4      ``gmac_only``        GCM look-aside jobs without text only (GMAC, tag checks); does not
                            restrict CMAC jobs
12:5   ``queues``           a bit per look-aside queue (bit 5 + i for queue i) allowed to use
                            the context
13     ``allow_cmac``       CMAC jobs may use the context
14     ``deny_gcm``         GCM and GMAC jobs and inline frames may not use the context
=====  ===================  ===================================================================

The modes a context allows are set by bits 14:13: 0 (both clear) GCM and GMAC only, so that a
policy which sets only bits 12:0 allows exactly what those bits say for GCM and no CMAC; 1
(``allow_cmac``) GCM, GMAC and CMAC; 3 (``allow_cmac`` and ``deny_gcm``) CMAC only; 2
(``deny_gcm`` alone) no job and no frame. One key should serve one mode: software that uses a
key for CMAC installs it CMAC only. A CMAC job on a context without ``allow_cmac``, and a GCM or
GMAC job on a context with ``deny_gcm``, end with ST_POLICY; an inline frame on a context with
``deny_gcm`` is flagged POLICY_FAIL ("Inline stream port"). The direction and queue bits apply
to CMAC jobs as to GCM jobs.

KL_INSTALL computes H = E(K, 0^128) through a lent AES slot and H^2..H^q through lent GHASH
multiplier slots while the context keeps serving its old key, writes the new context in one
cycle, and responds once every job and inline frame that read the context before that write has
finished. Jobs and frames that read the context after the write use the new key; a job in between
uses the old or the new key, never both (each job carries its key).
A job is bound to a key by the cycle in which the context store reads its context, not by the
order in which software posted it or rang the doorbell: a job posted before an install request
can read the context after the install's write and run with the new key. Software that needs
the old key for a job waits for that job's completion before it requests the install (or
installs the new key into another context and points the later descriptors at it); software
that needs the new key for a job posts it after the install's response. No job of any context waits
for an install. KL_ZERO_ONE clears one context, KL_ZERO_ALL clears every context, likewise
without holding any job: the response comes when the jobs and frames that read the cleared key
have finished. Only the jobs and frames of the operation's own context are waited for (zeroize
all: of every context). A job on a cleared context ends with ST_NO_KEY, a frame with NO_KEY.

PN state after an install (P = NEXT_PN, 0 counting as 1; W = REPLAY_WINDOW): transmit next PN P;
lowest acceptable PN max(1, P - W) (the receive state of a security association whose last
valid frame was P - 1: frames from P - W on pass the replay check); the threshold flag of the
context clear (section "Inline stream port", PN threshold).

PN management. Three operations read or move the PN state of one context without a reinstall
and without touching its key; they take effect between two frames of the context (the store's
read-modify-write pipeline orders them with the frame starts and ends) and answer without a
drain and without a key purge:

* KL_SET_TX_PN: transmit next PN := max(transmit next PN, NEXT_PN, 1). The PN only grows, so no
  set makes the engine reuse a PN; an exhausted context stays exhausted (a new install restarts
  it). A value at or above the PN threshold of the context's suite raises the threshold event
  at once (once per key, as for frames).
* KL_SET_RX_PN: lowest acceptable PN := max(lowest acceptable PN, NEXT_PN, 1). The lowest PN
  only grows, so no set re-admits a replayed frame (the key agreement entity of IEEE 802.1X
  raises it from the peer's reported transmit PN). Validated frames already between their
  frame start and their frame end are checked at their end against the raised value.
* KL_READ_PN: nothing changes.

Each of the three answers KLR_OK with the state after the operation: the context's cipher suite
(XPN), its transmit next PN and its lowest acceptable PN, each 65 bits (TX_NEXT_PN is 2^32 for
an exhausted 32-bit-PN context and 2^64 for an exhausted XPN context; RX_LOWEST_PN is 2^32 or
2^64 when the frame with the suite's last PN has been validated and nothing passes any more).
The PN state is not secret: it is the SecTAG's PN and the peer's. On a context without a key
(never installed, or zeroized) the state is zero (XPN 0, both PNs 0) and the sets work on it
like on any other (a later install overwrites it). A PN word with an uncorrectable ECC error
answers KLR_ECC_ERR with zero values, writes nothing and sets ``IRQ_STATUS.CTX_ECC``; the
next install or zeroize rewrites it.

At the end of every install and zeroize, one cycle before its response, the context store
pulses the key purge: every unit then clears the holding registers that can hold key or H bits
and hold no work in flight ("Context store", section "Copies of keys and H"); registers that carry
work of another context are overwritten as that work moves on. After a zeroize response no
register of the engine that holds no work in flight holds the erased key or H.

An inline frame in flight across an install or zeroize one of its context (started before the
write, ending after it) was decrypted with the old key: its replay check runs against the
receive state of the old key (the store keeps it until the last such frame has ended), and it
never moves the new key's replay state ("Inline stream port", section "Receive replay state"). A
frame in flight across a zeroize all leaves with REPLAY_FAIL: no receive state is kept.

Every context word is stored with SECDED check bits ("Context store", section "ECC"). A single-bit
error is corrected on every read and counted in ``CTX_ECC_CORR``; an uncorrectable error ends a
job with ST_CTX_ERR, a frame with CTX_ERR (or, on its frame end, REPLAY_FAIL), a PN operation
with KLR_ECC_ERR, sets ``IRQ_STATUS.CTX_ECC``, and is never used; the next install or zeroize of
the context rewrites the word. ``CTX_ECC_ERR`` names the context, the word (key word or PN
word) and the code word of the first such event since ``IRQ_STATUS.CTX_ECC`` was last cleared;
software reads it, then clears CTX_ECC (which re-arms the capture) and zeroizes and reinstalls
that context. With CTX_ECC set and CTX_ECC_ERR not valid (a second event came between the read
and the clear), software zeroizes and reinstalls every context it uses. The check bits carry
the context number, so a read of another context's row is such an event too.

A response carries OP, CTX, STATUS (3 bits) and, for the PN operations with KLR_OK, XPN,
TX_NEXT_PN (65 bits) and RX_LOWEST_PN (65 bits); those three fields are zero in every other
response. Statuses:

===============  =====  ==========================================================================
Status           Value  Meaning
===============  =====  ==========================================================================
KLR_OK           0      done
KLR_BAD_CTX      1      context number not below NumContexts (every operation but KL_ZERO_ALL)
KLR_BAD_SIZE     2      install: key size not built
KLR_BAD_OP       3      OP 6 or 7
KLR_BAD_PN       4      install with XPN = 0 and NEXT_PN of 2^32 or more; a set on a context of
                        32-bit PNs with NEXT_PN of 2^32 or more (nothing changes)
KLR_BAD_WINDOW   5      install with XPN = 1 and REPLAY_WINDOW above 2^30
KLR_ECC_ERR      6      PN operation: the context's PN word has an uncorrectable error
===============  =====  ==========================================================================

Checks in this order: KLR_BAD_OP, KLR_BAD_CTX, KLR_BAD_SIZE, KLR_BAD_PN (install),
KLR_BAD_WINDOW; a refused install, zeroize or bad OP answers in the next cycle and changes
nothing. A PN operation learns the context's suite from its PN word, so KLR_BAD_PN of a set and
KLR_ECC_ERR come from the store's PN pipeline, at the operation's normal response cycle. Cycles
from request to response: "Context store", section "Cycles from request to response"
(zonal-gateway, idle: install about 79 with the crypto core's lent-slot latencies, zeroize one
7, zeroize all 262, each PN operation 6).

Inline stream port
==================

The inline port protects and validates IEEE 802.1AE (MACsec) frames between the MAC and the
system: sideband word on the first ingress beat, IV = SCI || PN (32-bit PNs) or
(SSCI || PN) XOR salt (XPN), protect with the context's
transmit PN written into the SecTAG and the ICV appended, validate with the ICV checked and
stripped and the replay window, status on the last egress beat. Its specification (frame format,
GCM mapping, PN and replay state, errors, egress, latency) is the document "Inline stream port";
its ports are in "Jerez-ICE architecture" (section "Top-level ports"); the key-load install gives
each context its cipher suite, SCI or SSCI and salt, replay window, initial PN and usage policy
(section "Key-load port" above).

Driver (sw/)
============

``sw/jice_drv.c`` with ``jice_drv.h``, ``jice_desc.h`` and the generated ``jice_regs.h`` is a
small driver of this programming model, compiled as C11 with ``-Wall -Wextra -Werror``. It
owns no memory; the platform passes ``struct jice_io``:

* register and ring accessors (``rd32``, ``wr32``, ``mem_wr``, ``mem_rd``), all four or none
  (none: memory-mapped registers and CPU views of the rings);
* ``barrier(JICE_BARRIER_WMB)`` before every doorbell, so that descriptors, lists and
  completion slots written by the CPU are observable by the engine before the Q_PROD write
  (on AArch64 a DSB ST, as Linux's ``wmb()``; a C11 release fence orders accesses for other
  CPUs only, not normal memory against a device write), and ``barrier(JICE_BARRIER_RMB)``
  after a record was found by its PHASE, before the job's output is read (``dma_rmb()``);
  without the hook the driver uses a C11 sequentially consistent fence, enough only where the
  CPU orders normal memory against device accesses by itself;
* ``cache_clean`` and ``cache_inval`` for rings in memory the engine does not snoop (the
  caller does the same for its data buffers and lists).

``jice_doorbell`` writes Q_PROD and reads it back: a refused doorbell returns -JICE_EBUSY
(declared with ``warn_unused_result`` where the compiler has it), the descriptors stay posted
and the next call rings them; ``jice_poll`` finds completions by PHASE without a register read;
``jice_take_lost`` takes completions counted in Q_CPL whose record write failed and rewrites
their slots; ``jice_queue_flush`` returns the dropped range and rewrites its slots;
``jice_list_build`` and ``jice_desc_gather`` build gather descriptors;
``jice_err_info`` reads ERR_INFO and ERR_IDX; ``jice_ctx_ecc_corrected`` reads CTX_ECC_CORR;
``jice_ctx_ecc_error`` reads CTX_ECC_ERR;
``JICE_IRQ_CTX_ECC``, ``JICE_ST_POLICY`` and ``JICE_ST_CTX_ERR`` are in the headers.
``top_driver``, ``top_driver_bc``, ``top_driver_slow`` and ``top_driver_slow_bc`` run it through
DPI-C (``dv/top/jice_drv_dpi.cpp``).
