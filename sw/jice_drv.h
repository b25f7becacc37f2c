/*
 * Jerez-ICE minimal driver: ring setup, descriptor post, doorbell, completion poll.
 *
 * The driver owns no memory: the caller provides the register base (mapped uncached) and, per
 * queue, descriptor and completion rings in memory the engine reads and writes, with their bus
 * addresses. Keys are never handled here: they reach the engine only over its key-load port.
 * Functions return 0 on success or a negative JICE_E* code.
 */
#ifndef JICE_DRV_H
#define JICE_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "jice_regs.h"

#define JICE_EINVAL   1  /* argument outside the specification */
#define JICE_ENODEV   2  /* ID register does not read "JICE" */
#define JICE_EBUSY    3  /* ring full, or queue not in the required state */
#define JICE_ETIMEOUT 4  /* a bounded wait expired */

struct jice_dev {
    volatile uint32_t *regs;   /* APB register block */
    unsigned           queues; /* from CONFIG */
};

struct jice_queue {
    struct jice_dev  *dev;
    unsigned          qid;
    unsigned          log2;       /* ring entries = 2^log2 */
    struct jice_desc *desc;       /* descriptor ring, CPU view */
    struct jice_cpl  *cpl;        /* completion ring, CPU view */
    uint16_t          prod;       /* next descriptor index (shadow of Q_PROD) */
    uint16_t          done;       /* completions taken by jice_poll */
};

/* Register access */
uint32_t jice_rd32(const struct jice_dev *dev, uint32_t off);
void     jice_wr32(const struct jice_dev *dev, uint32_t off, uint32_t val);

/* Checks the ID register and reads the configuration. The engine starts disabled. */
int  jice_init(struct jice_dev *dev, volatile void *regs);
void jice_enable(const struct jice_dev *dev, int on);

/*
 * Program queue qid (disabled) with a ring of 2^log2 entries. desc_ring must hold 2^log2
 * struct jice_desc at bus address desc_bus (64-byte aligned); cpl_ring 2^log2 struct jice_cpl
 * at cpl_bus (16-byte aligned). The queue indices of the engine must be at PROD: after reset or
 * after jice_queue_flush.
 */
int jice_queue_setup(struct jice_queue *q, struct jice_dev *dev, unsigned qid, unsigned log2,
                     struct jice_desc *desc_ring, uint64_t desc_bus, struct jice_cpl *cpl_ring,
                     uint64_t cpl_bus, unsigned weight);
int jice_queue_enable(struct jice_queue *q, int on);
/* Disable, drop prefetched descriptors and wait (bounded by max_polls reads) for FLUSHED. */
int jice_queue_flush(struct jice_queue *q, unsigned max_polls);

/* Copy one descriptor into the ring (no doorbell). -JICE_EBUSY when the ring is full. */
int  jice_post(struct jice_queue *q, const struct jice_desc *d);
/* Make every posted descriptor visible to the engine and write Q_PROD. */
void jice_doorbell(struct jice_queue *q);
/* Take the next completion: 1 and *out filled, 0 when none is there yet. */
int  jice_poll(struct jice_queue *q, struct jice_cpl *out);

/* Descriptor of the compact form (buffer pointers in the descriptor) */
int jice_desc_compact(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                      const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_bus,
                      unsigned aad_len, uint64_t text_bus, unsigned text_len, uint64_t out_bus,
                      uint64_t tag_bus, unsigned tag_len, uint32_t cookie);

/* Interrupts */
uint32_t jice_irq_status(const struct jice_dev *dev);
void     jice_irq_clear(const struct jice_dev *dev, uint32_t bits);
void     jice_irq_enable(const struct jice_dev *dev, uint32_t bits);

#endif /* JICE_DRV_H */
