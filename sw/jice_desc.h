/*
 * Jerez-ICE descriptor, list entry and completion record layouts, status codes.
 *
 * Layouts follow the programming model specification (document "Programming model").
 * Descriptors, list entries and completion records are little-endian 64-bit words in memory;
 * the structs below assume a little-endian host. The register map is in jice_regs.h, generated
 * from the register source.
 */
#ifndef JICE_DESC_H
#define JICE_DESC_H

#include <stdint.h>

/* Ring sizes (Q_RING_SIZE) and alignments of the ring bases and lists */
#define JICE_RING_LOG2_MIN        2u
#define JICE_RING_LOG2_MAX        12u
#define JICE_DBASE_ALIGN          64u
#define JICE_CBASE_ALIGN          16u
#define JICE_LIST_ALIGN           16u

/* ------------------------------------------------------------------------------------------ */
/* Descriptor (64 bytes)                                                                       */
/* ------------------------------------------------------------------------------------------ */
struct jice_desc {
    uint64_t ctrl;     /* word 0: fields below */
    uint64_t cookie;   /* word 1: [31:0] cookie, [63:32] reserved (zero) */
    uint64_t aad;      /* word 2: AAD pointer, or AAD gather list pointer */
    uint64_t text;     /* word 3: text pointer, or text gather list pointer */
    uint64_t out;      /* word 4: output pointer, or output scatter list pointer */
    uint64_t tag;      /* word 5: tag pointer */
    uint64_t iv[2];    /* words 6, 7: IV bytes 0..15, or word 6 IV pointer (IV_LEN > 16) */
};

#define JICE_DESC_CTX(c)          ((uint64_t)((c) & 0xFFu))
#define JICE_DESC_DIR_DEC         (1ull << 8)
#define JICE_DESC_GMAC            (1ull << 9)
#define JICE_DESC_GATHER          (1ull << 10)
#define JICE_DESC_IRQ             (1ull << 11)
#define JICE_DESC_CMAC            (1ull << 12)  /* AES-CMAC: DIR 0 generate, 1 verify */
#define JICE_DESC_TAG_LEN(n)      ((uint64_t)((n) & 0x1Fu) << 16)
#define JICE_DESC_IV_LEN(n)       ((uint64_t)((n) & 0x7Fu) << 24)
#define JICE_DESC_AAD_LEN(n)      ((uint64_t)((n) & 0xFFFFu) << 32)
#define JICE_DESC_TEXT_LEN(n)     ((uint64_t)((n) & 0xFFFFu) << 48)
#define JICE_DESC_CTRL_RESERVED   0x0000000080E0E000ull

#define JICE_IV_MIN               1u
#define JICE_IV_MAX               64u
#define JICE_IV_INLINE_MAX        16u
#define JICE_LIST_MAX_ENTRIES     8u
/* AES-CMAC jobs: MAC length (TAG_LEN) 1..16 bytes; IV_LEN and AAD_LEN 0; the message is the text */
#define JICE_MAC_MIN              1u
#define JICE_MAC_MAX              16u

/* Gather or scatter list entry (16 bytes) */
struct jice_list_entry {
    uint64_t ptr;
    uint64_t len;      /* [15:0] length 1..65535, [63:16] reserved (zero) */
};

#define JICE_LIST_LEN_MAX         0xFFFFu

/* ------------------------------------------------------------------------------------------ */
/* Completion record (16 bytes)                                                                */
/* ------------------------------------------------------------------------------------------ */
struct jice_cpl {
    uint64_t info;     /* [7:0] status, [15:8] detail, [23:16] queue, [24] phase, [47:32] index */
    uint64_t cookie;   /* [31:0] cookie */
};

#define JICE_CPL_STATUS(w)        ((unsigned)((w) & 0xFFu))
#define JICE_CPL_DETAIL(w)        ((unsigned)(((w) >> 8) & 0xFFu))
#define JICE_CPL_QUEUE(w)         ((unsigned)(((w) >> 16) & 0xFFu))
#define JICE_CPL_PHASE_BIT        24u
#define JICE_CPL_PHASE(w)         ((unsigned)(((w) >> JICE_CPL_PHASE_BIT) & 1u))
#define JICE_CPL_IDX(w)           ((uint16_t)(((w) >> 32) & 0xFFFFu))
/* PHASE of the record of descriptor index idx on a ring of 2^log2 entries: 1 on the first pass
 * of the ring, flipped on every wrap (NOT bit log2 of the index) */
#define JICE_CPL_PHASE_OF(idx, log2) ((unsigned)((((unsigned)(idx) >> (log2)) & 1u) ^ 1u))

/* Status codes */
enum jice_status {
    JICE_ST_OK          = 0x00,
    JICE_ST_AUTH_FAIL   = 0x01,
    JICE_ST_RD_ERR      = 0x02,
    JICE_ST_WR_ERR      = 0x03,
    JICE_ST_MALFORMED   = 0x04,
    JICE_ST_NO_KEY      = 0x05,
    JICE_ST_DESC_RD_ERR = 0x06,
    JICE_ST_POLICY      = 0x07,  /* the context's usage policy forbids the job */
    JICE_ST_CTX_ERR     = 0x08   /* uncorrectable ECC error in the context's key word */
};

/* DETAIL of JICE_ST_MALFORMED */
enum jice_mal_detail {
    JICE_MAL_NONE      = 0x00,
    JICE_MAL_RESERVED  = 0x01,
    JICE_MAL_IV_LEN    = 0x02,
    JICE_MAL_TAG_LEN   = 0x03,
    JICE_MAL_CTX       = 0x04,
    JICE_MAL_GMAC_TEXT = 0x05,
    JICE_MAL_ADDR      = 0x06,
    JICE_MAL_LIST      = 0x07,
    JICE_MAL_CMAC_AAD  = 0x08,  /* CMAC with AAD_LEN > 0 */
    JICE_MAL_CMAC_IV   = 0x09,  /* CMAC with IV_LEN > 0 */
    JICE_MAL_MAC_LEN   = 0x0A,  /* CMAC with a MAC length of 0 or over 16 */
    JICE_MAL_CMAC_GMAC = 0x0B   /* CMAC with the GMAC bit */
};

#endif /* JICE_DESC_H */
