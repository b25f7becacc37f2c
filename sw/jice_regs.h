/*
 * Jerez-ICE register map, descriptor, list entry and completion record layouts, status codes.
 *
 * Offsets and fields follow the register map and programming model specifications (documents
 * "Register map" and "Programming model"). Registers are 32 bits wide, accessed with 32-bit
 * APB transfers only. Descriptors, list entries and completion records are little-endian
 * 64-bit words in memory; the structs below assume a little-endian host.
 */
#ifndef JICE_REGS_H
#define JICE_REGS_H

#include <stdint.h>

/* ------------------------------------------------------------------------------------------ */
/* Global registers                                                                            */
/* ------------------------------------------------------------------------------------------ */
#define JICE_REG_ID          0x000u /* RO  0x4A494345 ("JICE") */
#define JICE_REG_VERSION     0x004u /* RO */
#define JICE_REG_CONFIG      0x008u /* RO  build configuration */
#define JICE_REG_CTRL        0x010u /* RW */
#define JICE_REG_STATUS      0x014u /* RO */
#define JICE_REG_IRQ_STATUS  0x020u /* W1C */
#define JICE_REG_IRQ_ENABLE  0x024u /* RW */
#define JICE_REG_ERR_INFO    0x030u /* RO  first error since IRQ_STATUS.ERR was cleared */
#define JICE_REG_ERR_IDX     0x034u /* RO */
#define JICE_REG_COAL        0x040u /* RW  reserved, reads zero */

#define JICE_ID_VALUE        0x4A494345u
#define JICE_VERSION_VALUE   0x00010000u

/* CONFIG */
#define JICE_CONFIG_QUEUES(v)     ((v) & 0xFu)
#define JICE_CONFIG_CONTEXTS(v)   ((((v) >> 4) & 0xFFu) + 1u)
#define JICE_CONFIG_LANES(v)      (((v) >> 12) & 0xFu)
#define JICE_CONFIG_DATA128       (1u << 16)
#define JICE_CONFIG_UNROLLED      (1u << 17)
#define JICE_CONFIG_KEYSIZES(v)   (((v) >> 18) & 0x7u) /* bit 0: AES-128, 1: 192, 2: 256 */

/* CTRL */
#define JICE_CTRL_ENABLE          (1u << 0)

/* STATUS */
#define JICE_STATUS_IDLE          (1u << 0)
#define JICE_STATUS_KEYLOAD_BUSY  (1u << 1)

/* IRQ_STATUS, IRQ_ENABLE */
#define JICE_IRQ_CPL(q)           (1u << (q)) /* queue q wrote a completion with IRQ set */
#define JICE_IRQ_CPL_ALL          0xFFu
#define JICE_IRQ_ERR              (1u << 8)   /* status other than OK and AUTH_FAIL */
#define JICE_IRQ_AUTH             (1u << 9)   /* ST_AUTH_FAIL */

/* ERR_INFO */
#define JICE_ERR_INFO_STATUS(v)   ((v) & 0xFFu)
#define JICE_ERR_INFO_DETAIL(v)   (((v) >> 8) & 0xFFu)
#define JICE_ERR_INFO_QUEUE(v)    (((v) >> 16) & 0xFFu)
#define JICE_ERR_INFO_VALID       (1u << 31)

/* ------------------------------------------------------------------------------------------ */
/* Queue registers: queue n at JICE_QUEUE_BASE(n) + offset                                     */
/* ------------------------------------------------------------------------------------------ */
#define JICE_QUEUE_BASE(n)        (0x100u + 0x40u * (unsigned)(n))
#define JICE_MAX_QUEUES           8u

#define JICE_Q_CTRL               0x00u /* RW */
#define JICE_Q_STATUS             0x04u /* RO */
#define JICE_Q_RING_SIZE          0x08u /* RW, queue disabled only */
#define JICE_Q_DBASE_LO           0x10u /* RW, queue disabled only, [31:6] */
#define JICE_Q_DBASE_HI           0x14u /* RW, queue disabled only */
#define JICE_Q_CBASE_LO           0x18u /* RW, queue disabled only, [31:4] */
#define JICE_Q_CBASE_HI           0x1Cu /* RW, queue disabled only */
#define JICE_Q_PROD               0x20u /* RW  doorbell */
#define JICE_Q_CONS               0x24u /* RO */
#define JICE_Q_CPL                0x28u /* RO */

/* Q_CTRL */
#define JICE_Q_CTRL_ENABLE        (1u << 0)
#define JICE_Q_CTRL_FLUSH         (1u << 1) /* acts only in a write with ENABLE = 0 */
#define JICE_Q_CTRL_WEIGHT(w)     (((uint32_t)(w) & 0xFu) << 8)

/* Q_STATUS */
#define JICE_Q_STATUS_BUSY        (1u << 0)
#define JICE_Q_STATUS_FLUSHED     (1u << 1)

/* Q_RING_SIZE: log2 of the ring entries */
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
#define JICE_DESC_TAG_LEN(n)      ((uint64_t)((n) & 0x1Fu) << 16)
#define JICE_DESC_IV_LEN(n)       ((uint64_t)((n) & 0x7Fu) << 24)
#define JICE_DESC_AAD_LEN(n)      ((uint64_t)((n) & 0xFFFFu) << 32)
#define JICE_DESC_TEXT_LEN(n)     ((uint64_t)((n) & 0xFFFFu) << 48)
#define JICE_DESC_CTRL_RESERVED   0x0000000080E0F000ull

#define JICE_IV_MIN               1u
#define JICE_IV_MAX               64u
#define JICE_IV_INLINE_MAX        16u
#define JICE_LIST_MAX_ENTRIES     8u

/* Gather or scatter list entry (16 bytes) */
struct jice_list_entry {
    uint64_t ptr;
    uint64_t len;      /* [15:0] length 1..65535, [63:16] reserved (zero) */
};

/* ------------------------------------------------------------------------------------------ */
/* Completion record (16 bytes)                                                                */
/* ------------------------------------------------------------------------------------------ */
struct jice_cpl {
    uint64_t info;     /* [7:0] status, [15:8] detail, [23:16] queue, [47:32] index */
    uint64_t cookie;   /* [31:0] cookie */
};

#define JICE_CPL_STATUS(w)        ((unsigned)((w) & 0xFFu))
#define JICE_CPL_DETAIL(w)        ((unsigned)(((w) >> 8) & 0xFFu))
#define JICE_CPL_QUEUE(w)         ((unsigned)(((w) >> 16) & 0xFFu))
#define JICE_CPL_IDX(w)           ((uint16_t)(((w) >> 32) & 0xFFFFu))

/* Status codes */
enum jice_status {
    JICE_ST_OK          = 0x00,
    JICE_ST_AUTH_FAIL   = 0x01,
    JICE_ST_RD_ERR      = 0x02,
    JICE_ST_WR_ERR      = 0x03,
    JICE_ST_MALFORMED   = 0x04,
    JICE_ST_NO_KEY      = 0x05,
    JICE_ST_DESC_RD_ERR = 0x06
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
    JICE_MAL_LIST      = 0x07
};

#endif /* JICE_REGS_H */
