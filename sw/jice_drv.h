/*
 * Jerez-ICE minimal driver: ring setup, descriptor post, doorbell, completion poll by the
 * records' phase bit, flush with the dropped range, interrupt service with per-queue
 * coalescing, compact and gather descriptor builders, error capture, ECC, inline port and
 * bus-error counters.
 *
 * The driver owns no memory: the caller provides the register base (mapped as device memory)
 * and, per queue, descriptor and completion rings in memory the engine reads and writes, with
 * their bus addresses. A platform whose registers or rings are not reached by CPU loads and
 * stores (a simulation, a debug probe) passes accessors in a struct jice_io. The platform's
 * barriers and cache maintenance come through the same struct: C11 fences order the CPU's
 * accesses for other CPUs only, not normal memory against a device register write or a DMA
 * observer (on AArch64 that takes DSB, and cache maintenance where the engine is not coherent).
 * Keys are never handled here: they reach the engine only over its key-load port. Functions
 * return 0 on success or a negative JICE_E* code.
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

/* A result the caller must look at (a refused doorbell is never dropped silently) */
#if defined(__GNUC__) || defined(__clang__)
#define JICE_MUST_CHECK __attribute__((warn_unused_result))
#else
#define JICE_MUST_CHECK
#endif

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
#define JICE_IRQ_CTX_ECC    ((uint32_t)JICE__IRQ_STATUS__CTX_ECC_bm)

/* Barriers the driver asks the platform for */
enum jice_barrier {
    /* Ring memory written by the CPU (descriptors, lists, completion slots) is observable by
     * the engine before the following register write (the doorbell): AArch64 DSB ST, the
     * ordering of Linux's wmb() before writel_relaxed() */
    JICE_BARRIER_WMB = 1,
    /* A completion record seen with its phase is read before any later read of the job's
     * output or of the record's other words: AArch64 DMB LD or DSB LD, Linux's dma_rmb() */
    JICE_BARRIER_RMB = 2
};

/*
 * Platform services. Each pointer may be NULL:
 * rd32, wr32, mem_wr, mem_rd: register and ring access by offset and bus address; all four NULL
 *   means memory-mapped registers at regs and CPU views of the rings, all four set means no CPU
 *   mapping (regs may be NULL); a mix is refused.
 * barrier: NULL falls back to a C11 sequentially consistent fence, which is enough only where
 *   the CPU orders normal memory against device writes by itself (a simulation, x86).
 * cache_clean: write back CPU caches of [cpu, cpu + n) (bus address bus) before the engine reads
 *   it; cache_inval: invalidate them before the CPU reads what the engine wrote. NULL: the
 *   rings are coherent or uncached. The caller does the same for its data buffers.
 */
struct jice_io {
    uint32_t (*rd32)(void *ctx, uint32_t off);
    void     (*wr32)(void *ctx, uint32_t off, uint32_t val);
    void     (*mem_wr)(void *ctx, uint64_t bus, const void *src, size_t n);
    void     (*mem_rd)(void *ctx, uint64_t bus, void *dst, size_t n);
    void     (*barrier)(void *ctx, enum jice_barrier kind);
    void     (*cache_clean)(void *ctx, const void *cpu, uint64_t bus, size_t n);
    void     (*cache_inval)(void *ctx, void *cpu, uint64_t bus, size_t n);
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

/* Descriptors a flush dropped without a completion: indices first .. first + count - 1 */
struct jice_dropped {
    uint16_t first;
    unsigned count;
};

/* First error since IRQ_STATUS.ERR was cleared (ERR_INFO, ERR_IDX) */
struct jice_err_info {
    unsigned status;  /* enum jice_status; JICE_ST_WR_ERR also for a failed record write */
    unsigned detail;  /* enum jice_mal_detail of JICE_ST_MALFORMED */
    unsigned queue;
    uint16_t idx;     /* descriptor index */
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
 * at cpl_bus (16-byte aligned); both CPU views may be NULL when the device has accessors. The
 * queue must be idle (the engine refuses ring registers otherwise, -JICE_EBUSY): disabled,
 * Q_STATUS.BUSY clear and CPL at PROD, as after reset or after jice_queue_flush. Every
 * completion slot is written with the phase opposite to the one of the next record it takes.
 */
int jice_queue_setup(struct jice_queue *q, struct jice_dev *dev, unsigned qid, unsigned log2,
                     struct jice_desc *desc_ring, uint64_t desc_bus, struct jice_cpl *cpl_ring,
                     uint64_t cpl_bus, unsigned weight);
/*
 * Enable (on = 1) or disable the queue. It writes no completion slot: every slot already holds
 * the phase opposite to the one of the next record written to it, from jice_queue_setup, or,
 * for a slot the engine left without a record, from jice_take_lost or jice_queue_flush, which
 * rewrite such a slot before it is posted into again. Enabling after jice_queue_flush is
 * therefore as safe as after jice_queue_setup.
 */
int jice_queue_enable(struct jice_queue *q, int on);
/*
 * Disable the queue, flush it and wait (bounded by max_polls reads) for FLUSHED. Then take every
 * completion the engine wrote before the flush ended (found by phase, fn called for each, as
 * jice_irq_service does) and report in *dropped the descriptors after them, which the flush
 * dropped without a completion; software resubmits or fails them. A record whose write failed
 * (ERR_INFO ST_WR_ERR) also ends the records found. The slot of every index in *dropped gets
 * the phase of that index's own record (no record was written there, and the slot's old phase
 * is the one of the next lap's record), so that it is not taken as a completion one lap later.
 * The engine refuses doorbells and enabling while the flush is pending; after this call the
 * queue is idle and may be enabled (jice_queue_enable) or set up again.
 */
typedef void (*jice_cpl_fn)(void *arg, struct jice_queue *q, uint16_t idx,
                            const struct jice_cpl *cpl);
int jice_queue_flush(struct jice_queue *q, unsigned max_polls, jice_cpl_fn fn, void *arg,
                     struct jice_dropped *dropped);
/*
 * Interrupt coalescing of the queue: CPL rises after count completions that asked for an
 * interrupt (0 or 1: every one) or timeout core cycles after the oldest of them (0: never).
 */
int jice_queue_coalesce(struct jice_queue *q, unsigned count, uint32_t timeout);

/*
 * AXI4 protection type of the queue's reads and writes (ARPROT/AWPROT, bit 1 non-secure); bit 1
 * at 0 also makes the queue's registers secure-only. Call it from the secure world while the
 * queue is disabled (jice_queue_enable(q, 0)) and idle, nothing posted that has not completed:
 * the engine refuses the write otherwise (a bus error of the store).
 */
int jice_queue_prot(struct jice_queue *q, unsigned axprot);

/* Copy one descriptor into the ring (no doorbell). -JICE_EBUSY when the ring is full. */
int  jice_post(struct jice_queue *q, const struct jice_desc *d);
/*
 * Make every posted descriptor visible to the engine (barrier), write Q_PROD and read it back
 * (one register read). 0: the engine took the doorbell. -JICE_EBUSY: the engine refused it
 * (PSLVERR, Q_PROD unchanged: a flush is pending, or PROD would overrun the ring), and the
 * caller must handle it: the descriptors stay posted, and a later jice_doorbell (after the
 * flush, or after completions were taken) rings them. The engine refuses no doorbell of a
 * driver that posts only into slots whose completions it has taken (jice_post) while no flush
 * is pending. On a CPU that reports PSLVERR as an abort of the store, the abort comes first.
 */
JICE_MUST_CHECK int jice_doorbell(struct jice_queue *q);
/* Take the next completion: 1 and *out filled (*idx its descriptor index, if not NULL), 0 when
 * none is there yet. The record is found by its phase bit, without a register read. */
int  jice_poll(struct jice_queue *q, struct jice_cpl *out, uint16_t *idx);
/* Completions counted in Q_CPL whose record is not in the ring: their record write failed
 * (IRQ_STATUS.ERR, ERR_INFO ST_WR_ERR). Returns their number, at most max, and gives each to fn
 * with a record built by the driver (status JICE_ST_WR_ERR, cookie 0); one register read. After
 * fn, and before the slot is free to post into, the slot gets the phase of that index's own
 * record: it kept its old content, whose phase is the one of the next lap's record, and would
 * otherwise be taken as that record's completion before the engine wrote it. */
unsigned jice_take_lost(struct jice_queue *q, unsigned max, jice_cpl_fn fn, void *arg);
/* Free descriptor slots of the ring */
unsigned jice_space(const struct jice_queue *q);

/* Descriptor of the compact form (buffer pointers in the descriptor) */
int jice_desc_compact(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                      const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_bus,
                      unsigned aad_len, uint64_t text_bus, unsigned text_len, uint64_t out_bus,
                      uint64_t tag_bus, unsigned tag_len, uint32_t cookie);
/*
 * Gather or scatter list of n buffers (ptr[i], len[i]) into list[0..n-1]: 1 to 8 entries, each
 * length 1..65535, the sum (*total) at most 65535. The caller places list at a 16-byte aligned
 * bus address and cleans it from the caches before the doorbell.
 */
int jice_list_build(struct jice_list_entry *list, const uint64_t *ptr, const unsigned *len,
                    unsigned n, unsigned *total);
/* Descriptor of the gather form: AAD and text gather lists and the output scatter list at
 * 16-byte aligned bus addresses (a zero length has no list: its pointer is ignored) */
int jice_desc_gather(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                     const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_list_bus,
                     unsigned aad_len, uint64_t text_list_bus, unsigned text_len,
                     uint64_t out_list_bus, uint64_t tag_bus, unsigned tag_len, uint32_t cookie);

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

/*
 * Interrupt service: reads IRQ_STATUS, clears the causes that are set (first, so that a
 * completion arriving meanwhile raises the interrupt again), then takes every completion of
 * the queues in qs[0..nq-1] whose CPL bit was set, calling fn for each; with ERR set it also
 * takes, on every queue, the completions whose record write failed (jice_take_lost). Returns
 * the IRQ_STATUS value read; *taken (if not NULL) gets the number of completions.
 */
uint32_t jice_irq_service(struct jice_dev *dev, struct jice_queue *const qs[], unsigned nq,
                          jice_cpl_fn fn, void *arg, unsigned *taken);

/* Inline port: PN thresholds of 32-bit-PN and XPN contexts, the threshold event being reported
 * (1 and *ctx when INL_PN_CTX is valid; clear IRQ_STATUS.INL_PN to get the next pending context),
 * frame counters. The PN state of a context is read and set through the key-load port. */
struct jice_inl_counters {
    uint32_t protect_ok;
    uint32_t validate_ok;
    uint32_t icv_fail;
    uint32_t replay_fail;
    uint32_t other_err;
};
void jice_inl_pn_threshold(const struct jice_dev *dev, uint32_t pn);
void jice_inl_xpn_threshold(const struct jice_dev *dev, uint64_t pn);
int  jice_inl_pn_event(const struct jice_dev *dev, unsigned *ctx);
void jice_inl_read_counters(const struct jice_dev *dev, struct jice_inl_counters *c);
/* AXI4 responses the engine dropped because no burst was waiting for them */
uint32_t jice_bus_stale(const struct jice_dev *dev);
/* Context store reads that corrected a single-bit ECC error (CTX_ECC_CORR, saturating) */
uint32_t jice_ctx_ecc_corrected(const struct jice_dev *dev);
/* First error since IRQ_STATUS.ERR was cleared: 1 and *e filled when ERR_INFO is valid */
int      jice_err_info(const struct jice_dev *dev, struct jice_err_info *e);
/* First uncorrectable context-store ECC event since IRQ_STATUS.CTX_ECC was cleared (CTX_ECC_ERR):
 * 1 and the fields filled when it is valid (pn_word 1: the PN word, 0: the key word) */
struct jice_ctx_ecc_err {
    unsigned ctx;
    unsigned code_word;
    unsigned pn_word;
};
int      jice_ctx_ecc_error(const struct jice_dev *dev, struct jice_ctx_ecc_err *e);

#ifdef __cplusplus
}
#endif

#endif /* JICE_DRV_H */
