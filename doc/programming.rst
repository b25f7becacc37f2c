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

====  ========  ===============================================================================
Word  Bits      Field
====  ========  ===============================================================================
0     7:0       CTX: context number (< NumContexts)
0     8         DIR: 0 encrypt, 1 decrypt
0     9         GMAC: authenticate the AAD only; TEXT_LEN must be 0; the tag is written and
                DIR is ignored (a GMAC check is a decryption with TEXT_LEN 0)
0     10        GATHER: 0 compact (words 2 to 4 are buffer pointers), 1 lists (words 2 to 4
                point to gather and scatter lists)
0     11        IRQ: raise IRQ_STATUS.CPL of the queue on completion
0     20:16     TAG_LEN: bytes, 4, 8, 12, 13, 14, 15 or 16
0     30:24     IV_LEN: bytes, 1..64
0     47:32     AAD_LEN: bytes, 0..65535
0     63:48     TEXT_LEN: bytes, 0..65535
1     31:0      COOKIE: copied into the completion record
2     63:0      AAD pointer, or AAD gather list pointer (16-byte aligned)
3     63:0      text pointer, or text gather list pointer
4     63:0      output pointer, or output scatter list pointer
5     63:0      tag pointer: encryption and GMAC write TAG_LEN bytes here; decryption reads the
                expected tag from here
6, 7  127:0     IV bytes 0..15 (byte 0 at the lowest address) when IV_LEN <= 16; otherwise
                word 6 is the IV pointer and word 7 is reserved
====  ========  ===============================================================================

Reserved bits (word 0 bits 15:12, 23:21 and 31, word 1 bits 63:32, word 7 when IV_LEN > 16) must
be zero. Pointers may have any byte alignment (list pointers excepted) and must have no bit set at
or above AddrWidth.

A list entry is 16 bytes: bytes 0..7 the pointer, bytes 8..9 the length (1..65535), bytes
10..15 reserved. A list has as many entries as it takes for the lengths to sum to AAD_LEN,
TEXT_LEN (or TEXT_LEN for the scatter list), at most eight. A zero length (an empty buffer)
has no list: its pointer is ignored.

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
0x01  ST_AUTH_FAIL     Decryption: tag mismatch. The output buffer holds unauthenticated
                       plaintext and must be discarded.
0x02  ST_RD_ERR        SLVERR or DECERR on an IV, AAD, text, expected-tag or list read.
0x03  ST_WR_ERR        SLVERR or DECERR on an output or tag write.
0x04  ST_MALFORMED     A field outside the specification; DETAIL: 1 reserved bit, 2 IV length,
                       3 tag length, 4 context number, 5 GMAC with text, 6 pointer above
                       AddrWidth, 7 list (over eight entries, zero-length entry or sum mismatch).
0x05  ST_NO_KEY        The context holds no key.
0x06  ST_DESC_RD_ERR   SLVERR or DECERR on the descriptor fetch.
====  ===============  ==========================================================================

With any status other than ST_OK the output buffer content is undefined, and no tag is written
(a tag write already issued when a write error returns may have been done).
A failing job ends alone; the engine takes the next descriptor.

When several errors apply, the completion carries the first in this order:

1. descriptor fetch error (ST_DESC_RD_ERR; the cookie field of the record is then zero);
2. descriptor fields (ST_MALFORMED), the lowest detail code first: 1 reserved bit, 2 IV length,
   3 tag length, 4 context number, 5 GMAC with text, 6 a pointer in use with bits at or above
   AddrWidth (AAD when AAD_LEN > 0, text and output when TEXT_LEN > 0, the tag always, the IV when
   IV_LEN > 16), 7 a list pointer that is not 16-byte aligned;
3. lists (gather form), AAD then text then output list, entries in order: a read error gives
   ST_RD_ERR; a zero length, a ninth entry or a length sum past the field gives detail 7; an entry
   pointer with bits at or above AddrWidth gives detail 6; reserved bytes of entries are ignored;
4. a context without a key (ST_NO_KEY);
5. a read error on the IV, AAD, text or expected tag (ST_RD_ERR);
6. a write error on the output or the tag (ST_WR_ERR);
7. a tag mismatch of a decryption (ST_AUTH_FAIL).

Key-load port
=============

Core clock domain, valid/ready request and response. A request carries OP, CTX, KEY_SIZE and
KEY (256 bits, block order from bit 255). OP KL_INSTALL waits until no job in flight uses the
context, holds new jobs of the context, writes the key, computes H = E(K, 0^128) through a lent
AES slot and H^2..H^q through lent GHASH multiplier slots, writes them into the context and
responds. KL_ZERO_ONE clears one context; KL_ZERO_ALL clears every context. Responses come in
request order: KLR_OK, KLR_BAD_CTX (context number not below NumContexts), KLR_BAD_SIZE (key size
not built), KLR_BAD_OP. A job on a cleared context ends with ST_NO_KEY.

Inline stream port (specified; not built yet)
=============================================

The inline port protects and validates MACsec-style frames between the MAC and the system. Its
ports are in ``architecture.rst`` (section "Top-level ports"); ``known-issues.rst`` lists it as not
built, and ``jice_top`` holds its ready and valid outputs low. The interface it is to implement:

* Ingress (AXI4-Stream, ``DataWidth`` bits, ``tkeep`` per byte, ``tlast``): ``tuser`` carries the
  sideband word ``jice_sb_t`` on the first beat of a frame: CTX (context), DIR (0 protect, 1
  validate), MODE (integrity only, confidentiality, confidentiality with offset), CONF_OFFSET
  (bytes of user data sent in clear after the header: 0, 30 or 50 in practice), AAD_LEN (header
  bytes authenticated in front of the user data: DA, SA, SecTAG and the SCI when sent) and PN.
* IV: the context's 64-bit SCI followed by the 32-bit PN (a 96-bit IV, so J0 = SCI || PN || 1).
  The context word holds the SCI beside the key (its reserved policy field).
* Protect: integrity only authenticates the whole frame as AAD and appends the 16-byte ICV;
  confidentiality authenticates the header and CONF_OFFSET bytes, encrypts the rest and appends
  the ICV. The ICV follows the last payload beat within 16 cycles (``budget.rst``).
* Validate: the last 16 bytes of the frame are the ICV; the egress frame has them stripped and
  ``tuser`` carries ``jice_es_t`` on its last beat: ICV_FAIL on a mismatch, REPLAY_FAIL when PN
  is at or below the context's lowest accepted PN (replay window), NO_KEY.
* Per context: the transmit PN with an exhaustion threshold that raises an interrupt, and the
  receive replay state (lowest accepted PN and window) updated only by frames that validate.
* The scheduler gives the inline port strict priority: ``inl_req_i`` stops look-aside job
  issue at a job boundary and ``inl_gnt_o`` grants the crypto core.
