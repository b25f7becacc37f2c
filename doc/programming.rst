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
acknowledged. Software keeps PROD - CPL at or below the ring size. Queues are served by weighted
round robin: a queue with WEIGHT w starts up to w jobs before the next queue with work.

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
0     47:32     IDX: descriptor index
1     31:0      COOKIE
====  ========  ===============================================================================

Bits not listed (word 0 bits 31:24 and 63:48, word 1 bits 63:32) are written as zero.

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
OP              2       KL_INSTALL (0), KL_ZERO_ONE (1), KL_ZERO_ALL (2)
CTX             8       context number
KEY_SIZE        2       KEY_128 (0), KEY_192 (1), KEY_256 (2)
KEY             256     key, block order from bit 255 (AES-128 uses 255:128, AES-192 255:64)
SCI             64      install: secure channel identifier of the inline port (IV = SCI || PN)
REPLAY_WINDOW   32      install: replay window of the inline port, 0 = strict order
NEXT_PN         32      install: transmit and receive next PN of the inline port after the
                        install; 0 counts as 1
POLICY          15      install: usage policy (``jice_policy_t``, below)
==============  ======  ========================================================================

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

The zeroize operations use OP and CTX only. The SCI, window, initial PN and policy reach the
engine only through this port; no register sets or returns them, nor any key or H bit.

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
job with ST_CTX_ERR, a frame with CTX_ERR (or, on its frame end, REPLAY_FAIL), sets
``IRQ_STATUS.CTX_ECC``, and is never used; the next install or zeroize of the context rewrites
the word. Software that sees CTX_ECC should zeroize and reinstall the contexts it uses.

Responses (2-bit STATUS): KLR_OK 0, KLR_BAD_CTX 1 (context number not below NumContexts),
KLR_BAD_SIZE 2 (key size not built), KLR_BAD_OP 3. A refused request answers in the next cycle and changes nothing. Cycles from
request to response: "Context store", section "Cycles from request to response" (zonal-gateway,
idle: install about 79 with the crypto core's lent-slot latencies, zeroize one 7, zeroize all
262).

Inline stream port
==================

The inline port protects and validates IEEE 802.1AE (MACsec) frames between the MAC and the
system: sideband word on the first ingress beat, IV = SCI || PN, protect with the context's
transmit PN written into the SecTAG and the ICV appended, validate with the ICV checked and
stripped and the replay window, status on the last egress beat. Its specification (frame format,
GCM mapping, PN and replay state, errors, egress, latency) is the document "Inline stream port";
its ports are in "Jerez-ICE architecture" (section "Top-level ports"); the key-load install gives
each context its SCI, replay window, initial PN and usage policy (section "Key-load port" above).
