/*
 * Jerez-ICE minimal driver (see jice_drv.h).
 *
 * Ordering: descriptors are written to memory before the Q_PROD write that announces them
 * (release fence), and a completion record is read only after Q_CPL shows it (acquire fence).
 * On a platform where the engine's memory accesses are not coherent with the CPU caches, the
 * rings must be mapped uncached or the caller must add cache maintenance around these points.
 */
#include "jice_drv.h"

#include <stdatomic.h>
#include <string.h>

uint32_t jice_rd32(const struct jice_dev *dev, uint32_t off)
{
    return dev->regs[off / 4u];
}

void jice_wr32(const struct jice_dev *dev, uint32_t off, uint32_t val)
{
    dev->regs[off / 4u] = val;
}

static uint32_t q_rd(const struct jice_queue *q, uint32_t off)
{
    return jice_rd32(q->dev, JICE_QUEUE_BASE(q->qid) + off);
}

static void q_wr(const struct jice_queue *q, uint32_t off, uint32_t val)
{
    jice_wr32(q->dev, JICE_QUEUE_BASE(q->qid) + off, val);
}

int jice_init(struct jice_dev *dev, volatile void *regs)
{
    uint32_t cfg;

    if (dev == NULL || regs == NULL) {
        return -JICE_EINVAL;
    }
    dev->regs = (volatile uint32_t *)regs;
    if (jice_rd32(dev, JICE_REG_ID) != JICE_ID_VALUE) {
        return -JICE_ENODEV;
    }
    cfg = jice_rd32(dev, JICE_REG_CONFIG);
    dev->queues = JICE_CONFIG_QUEUES(cfg);
    if (dev->queues == 0u || dev->queues > JICE_MAX_QUEUES) {
        return -JICE_ENODEV;
    }
    return 0;
}

void jice_enable(const struct jice_dev *dev, int on)
{
    jice_wr32(dev, JICE_REG_CTRL, on ? JICE_CTRL_ENABLE : 0u);
}

int jice_queue_setup(struct jice_queue *q, struct jice_dev *dev, unsigned qid, unsigned log2,
                     struct jice_desc *desc_ring, uint64_t desc_bus, struct jice_cpl *cpl_ring,
                     uint64_t cpl_bus, unsigned weight)
{
    if (q == NULL || dev == NULL || desc_ring == NULL || cpl_ring == NULL) {
        return -JICE_EINVAL;
    }
    if (qid >= dev->queues || log2 < JICE_RING_LOG2_MIN || log2 > JICE_RING_LOG2_MAX ||
        weight > 15u || (desc_bus % JICE_DBASE_ALIGN) != 0u || (cpl_bus % JICE_CBASE_ALIGN) != 0u) {
        return -JICE_EINVAL;
    }
    q->dev  = dev;
    q->qid  = qid;
    q->log2 = log2;
    q->desc = desc_ring;
    q->cpl  = cpl_ring;
    if ((q_rd(q, JICE_Q_CTRL) & JICE_Q_CTRL_ENABLE) != 0u) {
        return -JICE_EBUSY; /* ring registers accept writes only while the queue is disabled */
    }
    memset(cpl_ring, 0, sizeof(struct jice_cpl) << log2);
    q_wr(q, JICE_Q_RING_SIZE, log2);
    q_wr(q, JICE_Q_DBASE_LO, (uint32_t)desc_bus);
    q_wr(q, JICE_Q_DBASE_HI, (uint32_t)(desc_bus >> 32));
    q_wr(q, JICE_Q_CBASE_LO, (uint32_t)cpl_bus);
    q_wr(q, JICE_Q_CBASE_HI, (uint32_t)(cpl_bus >> 32));
    q_wr(q, JICE_Q_CTRL, JICE_Q_CTRL_WEIGHT(weight));
    /* The engine's indices are at PROD (reset or flush): start software from there */
    q->prod = (uint16_t)q_rd(q, JICE_Q_PROD);
    q->done = q->prod;
    return 0;
}

int jice_queue_enable(struct jice_queue *q, int on)
{
    uint32_t ctrl;

    if (q == NULL) {
        return -JICE_EINVAL;
    }
    ctrl = q_rd(q, JICE_Q_CTRL) & ~(JICE_Q_CTRL_ENABLE | JICE_Q_CTRL_FLUSH);
    q_wr(q, JICE_Q_CTRL, ctrl | (on ? JICE_Q_CTRL_ENABLE : 0u));
    return 0;
}

int jice_queue_flush(struct jice_queue *q, unsigned max_polls)
{
    uint32_t ctrl;
    unsigned n;

    if (q == NULL) {
        return -JICE_EINVAL;
    }
    ctrl = q_rd(q, JICE_Q_CTRL) & ~(JICE_Q_CTRL_ENABLE | JICE_Q_CTRL_FLUSH);
    q_wr(q, JICE_Q_CTRL, ctrl | JICE_Q_CTRL_FLUSH);
    for (n = 0; n < max_polls; n++) {
        if ((q_rd(q, JICE_Q_STATUS) & JICE_Q_STATUS_FLUSHED) != 0u) {
            /* CONS and CPL now equal PROD: descriptors without a completion were dropped */
            q->done = (uint16_t)q_rd(q, JICE_Q_CPL);
            return 0;
        }
    }
    return -JICE_ETIMEOUT;
}

int jice_post(struct jice_queue *q, const struct jice_desc *d)
{
    uint16_t size;

    if (q == NULL || d == NULL) {
        return -JICE_EINVAL;
    }
    size = (uint16_t)(1u << q->log2);
    /* A slot is free once software has taken the completion of its previous descriptor */
    if ((uint16_t)(q->prod - q->done) >= size) {
        return -JICE_EBUSY;
    }
    q->desc[q->prod & (size - 1u)] = *d;
    q->prod = (uint16_t)(q->prod + 1u);
    return 0;
}

void jice_doorbell(struct jice_queue *q)
{
    atomic_thread_fence(memory_order_release);
    q_wr(q, JICE_Q_PROD, q->prod);
}

int jice_poll(struct jice_queue *q, struct jice_cpl *out)
{
    uint16_t hw_cpl;
    uint16_t size;

    if (q == NULL || out == NULL) {
        return -JICE_EINVAL;
    }
    hw_cpl = (uint16_t)q_rd(q, JICE_Q_CPL);
    if (hw_cpl == q->done) {
        return 0;
    }
    atomic_thread_fence(memory_order_acquire);
    size = (uint16_t)(1u << q->log2);
    *out = q->cpl[q->done & (size - 1u)];
    q->done = (uint16_t)(q->done + 1u);
    return 1;
}

int jice_desc_compact(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                      const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_bus,
                      unsigned aad_len, uint64_t text_bus, unsigned text_len, uint64_t out_bus,
                      uint64_t tag_bus, unsigned tag_len, uint32_t cookie)
{
    unsigned i;

    if (d == NULL || iv_len < JICE_IV_MIN || iv_len > JICE_IV_MAX || aad_len > 0xFFFFu ||
        text_len > 0xFFFFu || (gmac && text_len != 0u) || ctx > 0xFFu) {
        return -JICE_EINVAL;
    }
    if (!(tag_len == 4u || tag_len == 8u || (tag_len >= 12u && tag_len <= 16u))) {
        return -JICE_EINVAL;
    }
    if (iv_len <= JICE_IV_INLINE_MAX && iv == NULL) {
        return -JICE_EINVAL;
    }
    memset(d, 0, sizeof(*d));
    d->ctrl = JICE_DESC_CTX(ctx) | JICE_DESC_TAG_LEN(tag_len) | JICE_DESC_IV_LEN(iv_len) |
              JICE_DESC_AAD_LEN(aad_len) | JICE_DESC_TEXT_LEN(text_len);
    if (decrypt) {
        d->ctrl |= JICE_DESC_DIR_DEC;
    }
    if (gmac) {
        d->ctrl |= JICE_DESC_GMAC;
    }
    if (irq) {
        d->ctrl |= JICE_DESC_IRQ;
    }
    d->cookie = cookie;
    d->aad    = aad_bus;
    d->text   = text_bus;
    d->out    = out_bus;
    d->tag    = tag_bus;
    if (iv_len <= JICE_IV_INLINE_MAX) {
        /* IV byte i at byte i of words 6 and 7 (little-endian words) */
        for (i = 0; i < iv_len; i++) {
            d->iv[i / 8u] |= (uint64_t)iv[i] << (8u * (i % 8u));
        }
    } else {
        d->iv[0] = iv_bus;
    }
    return 0;
}

uint32_t jice_irq_status(const struct jice_dev *dev)
{
    return jice_rd32(dev, JICE_REG_IRQ_STATUS);
}

void jice_irq_clear(const struct jice_dev *dev, uint32_t bits)
{
    jice_wr32(dev, JICE_REG_IRQ_STATUS, bits);
}

void jice_irq_enable(const struct jice_dev *dev, uint32_t bits)
{
    jice_wr32(dev, JICE_REG_IRQ_ENABLE, bits);
}
