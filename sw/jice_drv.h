/*
 * Jerez-ICE minimal driver: ring setup, descriptor post, doorbell, completion poll, interrupt
 * service with per-queue coalescing, inline port and bus-error counters.
 *
 * The driver owns no memory: the caller provides the register base (mapped uncached) and, per
 * queue, descriptor and completion rings in memory the engine reads and writes, with their bus
 * addresses. A platform whose registers or rings are not reached by CPU loads and stores (a
 * simulation, a debug probe) passes a struct jice_io instead. Keys are never handled here: they
 * reach the engine only over its key-load port. Functions return 0 on success or a negative
 * JICE_E* code.
 */
#ifndef JICE_DRV_H
#define JICE_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "jice_desc.h"
#include "jice_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define JICE_EINVAL   1  /* argument outside the specification */
#define JICE_ENODEV   2  /* ID register does not read "JICE" */
#define JICE_EBUSY    3  /* ring full, or queue not in the required state */
#define JICE_ETIMEOUT 4  /* a bounded wait expired */

/* Register offsets and fields from the generated map (jice_regs.h) */
typedef jice__Qx__stride40_t jice_queue_regs_t;
#define JICE_MAX_QUEUES     ((unsigned)(sizeof(((jice_t *)0)->Q) / sizeof(jice_queue_regs_t)))
#define JICE_REG(reg)       ((uint32_t)offsetof(jice_t, reg))
#define JICE_QREG(n, reg)                                                                 \
    ((uint32_t)(offsetof(jice_t, Q) + (uint32_t)(n) * sizeof(jice_queue_regs_t) +         \
                offsetof(jice_queue_regs_t, reg)))
#define JICE_FIELD(reg, fld, v) \
    (((uint32_t)(v) << JICE__##reg##__##fld##_bp) & (uint32_t)JICE__##reg##__##fld##_bm)
#define JICE_GET(reg, fld, v) \
    (((uint32_t)(v) & (uint32_t)JICE__##reg##__##fld##_bm) >> JICE__##reg##__##fld##_bp)
#define JICE_QFIELD(reg, fld, v) \
    (((uint32_t)(v) << JICE__QX__##reg##__##fld##_bp) & (uint32_t)JICE__QX__##reg##__##fld##_bm)
#define JICE_QGET(reg, fld, v) \
    (((uint32_t)(v) & (uint32_t)JICE__QX__##reg##__##fld##_bm) >> JICE__QX__##reg##__##fld##_bp)

#define JICE_ID_VALUE       ((uint32_t)JICE__ID__ID_reset)
#define JICE_IRQ_CPL(q)     (1u << (JICE__IRQ_STATUS__CPL_bp + (q)))
#define JICE_IRQ_CPL_ALL    ((uint32_t)JICE__IRQ_STATUS__CPL_bm)
#define JICE_IRQ_ERR        ((uint32_t)JICE__IRQ_STATUS__ERR_bm)
#define JICE_IRQ_AUTH       ((uint32_t)JICE__IRQ_STATUS__AUTH_bm)
#define JICE_IRQ_INL_PN     ((uint32_t)JICE__IRQ_STATUS__INL_PN_bm)
#define JICE_IRQ_STALE      ((uint32_t)JICE__IRQ_STATUS__STALE_bm)

/* Register and ring access of a platform without CPU-mapped registers and rings */
struct jice_io {
    uint32_t (*rd32)(void *ctx, uint32_t off);
    void     (*wr32)(void *ctx, uint32_t off, uint32_t val);
    void     (*mem_wr)(void *ctx, uint64_t bus, const void *src, size_t n);
    void     (*mem_rd)(void *ctx, uint64_t bus, void *dst, size_t n);
    void     *ctx;
};

struct jice_dev {
    volatile uint32_t    *regs;    /* APB register block (NULL with io) */
    const struct jice_io *io;      /* NULL: memory-mapped registers, CPU views of the rings */
    unsigned              queues;  /* from CONFIG */
};

struct jice_queue {
    struct jice_dev  *dev;
    unsigned          qid;
    unsigned          log2;       /* ring entries = 2^log2 */
    struct jice_desc *desc;       /* descriptor ring, CPU view (unused with io) */
    struct jice_cpl  *cpl;        /* completion ring, CPU view (unused with io) */
    uint64_t          desc_bus;
    uint64_t          cpl_bus;
    uint16_t          prod;       /* next descriptor index (shadow of Q_PROD) */
    uint16_t          done;       /* completions taken by jice_poll */
};

/* Register access */
uint32_t jice_rd32(const struct jice_dev *dev, uint32_t off);
void     jice_wr32(const struct jice_dev *dev, uint32_t off, uint32_t val);

/* Checks the ID register and reads the configuration. The engine starts disabled. io may be
 * NULL (memory-mapped registers at regs). */
int  jice_init(struct jice_dev *dev, volatile void *regs, const struct jice_io *io);
void jice_enable(const struct jice_dev *dev, int on);

/*
 * Program queue qid (disabled) with a ring of 2^log2 entries. desc_ring must hold 2^log2
 * struct jice_desc at bus address desc_bus (64-byte aligned); cpl_ring 2^log2 struct jice_cpl
 * at cpl_bus (16-byte aligned); both CPU views may be NULL when the device has io. The queue
 * indices of the engine must be at PROD: after reset or after jice_queue_flush.
 */
int jice_queue_setup(struct jice_queue *q, struct jice_dev *dev, unsigned qid, unsigned log2,
                     struct jice_desc *desc_ring, uint64_t desc_bus, struct jice_cpl *cpl_ring,
                     uint64_t cpl_bus, unsigned weight);
int jice_queue_enable(struct jice_queue *q, int on);
/* Disable, drop prefetched descriptors and wait (bounded by max_polls reads) for FLUSHED. */
int jice_queue_flush(struct jice_queue *q, unsigned max_polls);
/*
 * Interrupt coalescing of the queue: CPL rises after count completions that asked for an
 * interrupt (0 or 1: every one) or timeout core cycles after the oldest of them (0: never).
 */
int jice_queue_coalesce(struct jice_queue *q, unsigned count, uint32_t timeout);

/* Copy one descriptor into the ring (no doorbell). -JICE_EBUSY when the ring is full. */
int  jice_post(struct jice_queue *q, const struct jice_desc *d);
/* Make every posted descriptor visible to the engine and write Q_PROD. */
void jice_doorbell(struct jice_queue *q);
/* Take the next completion: 1 and *out filled (*idx its descriptor index, if not NULL), 0 when
 * none is there yet. */
int  jice_poll(struct jice_queue *q, struct jice_cpl *out, uint16_t *idx);
/* Free descriptor slots of the ring */
unsigned jice_space(const struct jice_queue *q);

/* Descriptor of the compact form (buffer pointers in the descriptor) */
int jice_desc_compact(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                      const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_bus,
                      unsigned aad_len, uint64_t text_bus, unsigned text_len, uint64_t out_bus,
                      uint64_t tag_bus, unsigned tag_len, uint32_t cookie);

/*
 * AES-CMAC descriptor: the MAC of msg_len bytes (0..65535) at msg_bus (gather: msg_bus is a
 * 16-byte aligned list of entries summing to msg_len), mac_len bytes (1..16) written to mac_bus
 * (verify = 0) or compared with the expected MAC at mac_bus (verify = 1: ST_OK or
 * ST_AUTH_FAIL, nothing written). The context's policy must allow CMAC.
 */
int jice_desc_cmac(struct jice_desc *d, unsigned ctx, int verify, int gather, int irq,
                   uint64_t msg_bus, unsigned msg_len, uint64_t mac_bus, unsigned mac_len,
                   uint32_t cookie);

/* Interrupts */
uint32_t jice_irq_status(const struct jice_dev *dev);
void     jice_irq_clear(const struct jice_dev *dev, uint32_t bits);
void     jice_irq_enable(const struct jice_dev *dev, uint32_t bits);

/* Called for each completion that jice_irq_service takes */
typedef void (*jice_cpl_fn)(void *arg, struct jice_queue *q, uint16_t idx,
                            const struct jice_cpl *cpl);
/*
 * Interrupt service: reads IRQ_STATUS, clears the causes that are set (first, so that a
 * completion arriving meanwhile raises the interrupt again), then takes every completion of
 * the queues in qs[0..nq-1] whose CPL bit was set, calling fn for each. Returns the IRQ_STATUS
 * value read; *taken (if not NULL) gets the number of completions.
 */
uint32_t jice_irq_service(struct jice_dev *dev, struct jice_queue *const qs[], unsigned nq,
                          jice_cpl_fn fn, void *arg, unsigned *taken);

/* Inline port: PN exhaustion threshold, first threshold event (1 and *ctx when INL_PN_CTX is
 * valid), frame counters */
struct jice_inl_counters {
    uint32_t protect_ok;
    uint32_t validate_ok;
    uint32_t icv_fail;
    uint32_t replay_fail;
    uint32_t other_err;
};
void jice_inl_pn_threshold(const struct jice_dev *dev, uint32_t pn);
int  jice_inl_pn_event(const struct jice_dev *dev, unsigned *ctx);
void jice_inl_read_counters(const struct jice_dev *dev, struct jice_inl_counters *c);
/* AXI4 responses the engine dropped because no burst was waiting for them */
uint32_t jice_bus_stale(const struct jice_dev *dev);

#ifdef __cplusplus
}
#endif

#endif /* JICE_DRV_H */
