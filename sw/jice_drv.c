/*
 * Jerez-ICE minimal driver (see jice_drv.h).
 *
 * Ordering: a descriptor is cleaned from the caches when it is written and ordered before the
 * Q_PROD write that announces it (JICE_BARRIER_WMB); a completion slot is invalidated before it
 * is read, and a record seen with its expected phase is ordered before any later read
 * (JICE_BARRIER_RMB). The engine writes a record only after every data and tag write of its job
 * was acknowledged, and records of a queue in index order, so the phase of the record at the
 * next index is the whole completion test. The platform provides the barriers and the cache
 * maintenance through struct jice_io; without them a C11 fence is used (see jice_drv.h).
 */
#include "jice_drv.h"

#include <stdatomic.h>
#include <string.h>

/* The platform has register and ring accessors (else memory-mapped registers, CPU views) */
static int has_access(const struct jice_dev *dev)
{
    return dev->io != NULL && dev->io->rd32 != NULL;
}

uint32_t jice_rd32(const struct jice_dev *dev, uint32_t off)
{
    if (has_access(dev)) {
        return dev->io->rd32(dev->io->ctx, off);
    }
    return dev->regs[off / 4u];
}

void jice_wr32(const struct jice_dev *dev, uint32_t off, uint32_t val)
{
    if (has_access(dev)) {
        dev->io->wr32(dev->io->ctx, off, val);
        return;
    }
    dev->regs[off / 4u] = val;
}

static void plat_barrier(const struct jice_dev *dev, enum jice_barrier kind)
{
    if (dev->io != NULL && dev->io->barrier != NULL) {
        dev->io->barrier(dev->io->ctx, kind);
    } else {
        atomic_thread_fence(memory_order_seq_cst);
    }
}

static void plat_clean(const struct jice_dev *dev, const void *cpu, uint64_t bus, size_t n)
{
    if (dev->io != NULL && dev->io->cache_clean != NULL) {
        dev->io->cache_clean(dev->io->ctx, cpu, bus, n);
    }
}

static void plat_inval(const struct jice_dev *dev, void *cpu, uint64_t bus, size_t n)
{
    if (dev->io != NULL && dev->io->cache_inval != NULL) {
        dev->io->cache_inval(dev->io->ctx, cpu, bus, n);
    }
}

#define Q_RD(q, reg)      jice_rd32((q)->dev, JICE_QREG((q)->qid, reg))
#define Q_WR(q, reg, val) jice_wr32((q)->dev, JICE_QREG((q)->qid, reg), (val))

/* Ring memory: CPU view, or the platform's access by bus address */
static void ring_write(const struct jice_queue *q, uint64_t bus, void *cpu, const void *src,
                       size_t n)
{
    const struct jice_io *io = q->dev->io;

    if (has_access(q->dev)) {
        io->mem_wr(io->ctx, bus, src, n);
    } else {
        memcpy(cpu, src, n);
    }
    plat_clean(q->dev, cpu, bus, n);
}

static void ring_read(const struct jice_queue *q, uint64_t bus, const void *cpu, void *dst,
                      size_t n)
{
    const struct jice_io *io = q->dev->io;

    plat_inval(q->dev, (void *)(uintptr_t)cpu, bus, n);
    if (has_access(q->dev)) {
        io->mem_rd(io->ctx, bus, dst, n);
    } else {
        memcpy(dst, cpu, (size_t)n);
    }
}

/* Write the completion slot of index idx with the phase of idx's own record, the opposite of
 * the phase of the next record written there (index idx + ring size): for a slot the engine
 * left without a record of idx (a failed record write, a descriptor dropped by a flush), which
 * would otherwise still hold the phase of idx - ring size, and with it the phase of
 * idx + ring size */
static void slot_pass_over(const struct jice_queue *q, uint16_t idx)
{
    struct jice_cpl c;
    unsigned        slot = idx & ((1u << q->log2) - 1u);

    c.info   = (uint64_t)JICE_CPL_PHASE_OF(idx, q->log2) << JICE_CPL_PHASE_BIT;
    c.cookie = 0u;
    ring_write(q, q->cpl_bus + (uint64_t)slot * sizeof(c),
               q->cpl == NULL ? NULL : q->cpl + slot, &c, sizeof(c));
}

int jice_init(struct jice_dev *dev, volatile void *regs, const struct jice_io *io)
{
    uint32_t cfg;

    unsigned n_acc;

    if (dev == NULL) {
        return -JICE_EINVAL;
    }
    n_acc = 0u;
    if (io != NULL) {
        n_acc = (io->rd32 != NULL) + (io->wr32 != NULL) + (io->mem_wr != NULL) +
                (io->mem_rd != NULL);
    }
    if ((n_acc != 0u && n_acc != 4u) || (regs == NULL && n_acc == 0u)) {
        return -JICE_EINVAL;
    }
    dev->regs = (volatile uint32_t *)regs;
    dev->io   = io;
    if (jice_rd32(dev, JICE_REG(ID)) != JICE_ID_VALUE) {
        return -JICE_ENODEV;
    }
    cfg = jice_rd32(dev, JICE_REG(CONFIG));
    dev->queues = JICE_GET(CONFIG, QUEUES, cfg);
    if (dev->queues == 0u || dev->queues > JICE_MAX_QUEUES) {
        return -JICE_ENODEV;
    }
    return 0;
}

void jice_enable(const struct jice_dev *dev, int on)
{
    jice_wr32(dev, JICE_REG(CTRL), JICE_FIELD(CTRL, ENABLE, on ? 1u : 0u));
}

int jice_queue_setup(struct jice_queue *q, struct jice_dev *dev, unsigned qid, unsigned log2,
                     struct jice_desc *desc_ring, uint64_t desc_bus, struct jice_cpl *cpl_ring,
                     uint64_t cpl_bus, unsigned weight)
{
    uint16_t prod;
    unsigned k;

    if (q == NULL || dev == NULL || (!has_access(dev) && (desc_ring == NULL || cpl_ring == NULL))) {
        return -JICE_EINVAL;
    }
    if (qid >= dev->queues || log2 < JICE_RING_LOG2_MIN || log2 > JICE_RING_LOG2_MAX ||
        weight > JICE_QGET(Q_CTRL, WEIGHT, JICE__QX__Q_CTRL__WEIGHT_bm) ||
        (desc_bus % JICE_DBASE_ALIGN) != 0u || (cpl_bus % JICE_CBASE_ALIGN) != 0u) {
        return -JICE_EINVAL;
    }
    q->dev  = dev;
    q->qid  = qid;
    q->log2 = log2;
    q->desc     = desc_ring;
    q->cpl      = cpl_ring;
    q->desc_bus = desc_bus;
    q->cpl_bus  = cpl_bus;
    /* Ring registers are accepted only while the queue is idle */
    prod = (uint16_t)JICE_QGET(Q_PROD, IDX, Q_RD(q, Q_PROD));
    if (JICE_QGET(Q_CTRL, ENABLE, Q_RD(q, Q_CTRL)) != 0u ||
        JICE_QGET(Q_STATUS, BUSY, Q_RD(q, Q_STATUS)) != 0u ||
        (uint16_t)JICE_QGET(Q_CPL, IDX, Q_RD(q, Q_CPL)) != prod) {
        return -JICE_EBUSY;
    }
    /* Every slot holds the phase opposite to the one of the next record written to it */
    for (k = 0; k < (1u << log2); k++) {
        struct jice_cpl c;
        uint16_t        idx  = (uint16_t)(prod + k);
        unsigned        slot = idx & ((1u << log2) - 1u);

        c.info   = (uint64_t)(JICE_CPL_PHASE_OF(idx, log2) ^ 1u) << JICE_CPL_PHASE_BIT;
        c.cookie = 0u;
        ring_write(q, cpl_bus + (uint64_t)slot * sizeof(c), cpl_ring + slot, &c, sizeof(c));
    }
    Q_WR(q, Q_RING_SIZE, JICE_QFIELD(Q_RING_SIZE, LOG2, log2));
    Q_WR(q, Q_DBASE_LO, (uint32_t)desc_bus);
    Q_WR(q, Q_DBASE_HI, JICE_QFIELD(Q_DBASE_HI, BASE, desc_bus >> 32));
    Q_WR(q, Q_CBASE_LO, (uint32_t)cpl_bus);
    Q_WR(q, Q_CBASE_HI, JICE_QFIELD(Q_CBASE_HI, BASE, cpl_bus >> 32));
    Q_WR(q, Q_CTRL, JICE_QFIELD(Q_CTRL, WEIGHT, weight));
    /* The slots are written before the engine may write a record */
    plat_barrier(dev, JICE_BARRIER_WMB);
    q->prod = prod;
    q->done = prod;
    return 0;
}

int jice_queue_enable(struct jice_queue *q, int on)
{
    uint32_t ctrl;

    if (q == NULL) {
        return -JICE_EINVAL;
    }
    ctrl = Q_RD(q, Q_CTRL) & ~(JICE__QX__Q_CTRL__ENABLE_bm | JICE__QX__Q_CTRL__FLUSH_bm);
    Q_WR(q, Q_CTRL, ctrl | JICE_QFIELD(Q_CTRL, ENABLE, on ? 1u : 0u));
    return 0;
}

int jice_queue_flush(struct jice_queue *q, unsigned max_polls, jice_cpl_fn fn, void *arg,
                     struct jice_dropped *dropped)
{
    uint32_t        ctrl;
    unsigned        n;
    uint16_t        end;
    struct jice_cpl c;
    uint16_t        idx;

    if (q == NULL) {
        return -JICE_EINVAL;
    }
    ctrl = Q_RD(q, Q_CTRL) & ~(JICE__QX__Q_CTRL__ENABLE_bm | JICE__QX__Q_CTRL__FLUSH_bm);
    Q_WR(q, Q_CTRL, ctrl);
    Q_WR(q, Q_CTRL, ctrl | JICE_QFIELD(Q_CTRL, FLUSH, 1u));
    for (n = 0; n < max_polls; n++) {
        if (JICE_QGET(Q_STATUS, FLUSHED, Q_RD(q, Q_STATUS)) != 0u) {
            break;
        }
    }
    if (n == max_polls) {
        return -JICE_ETIMEOUT;
    }
    /* CONS and CPL now equal PROD; the records written are a prefix from done on */
    end = (uint16_t)JICE_QGET(Q_CPL, IDX, Q_RD(q, Q_CPL));
    while (q->done != end && jice_poll(q, &c, &idx) == 1) {
        if (fn != NULL) {
            fn(arg, q, idx, &c);
        }
    }
    if (dropped != NULL) {
        dropped->first = q->done;
        dropped->count = (uint16_t)(end - q->done);
    }
    /* No record was written for these indices: their slots still hold the phase of the lap
     * before, which is the phase of the next lap's records */
    for (idx = q->done; idx != end; idx++) {
        slot_pass_over(q, idx);
    }
    q->done = end;
    q->prod = end;
    return 0;
}

int jice_queue_coalesce(struct jice_queue *q, unsigned count, uint32_t timeout)
{
    if (q == NULL || count > JICE__QX__Q_COAL__COUNT_bm ||
        timeout > (JICE__QX__Q_COAL__TIMEOUT_bm >> JICE__QX__Q_COAL__TIMEOUT_bp)) {
        return -JICE_EINVAL;
    }
    Q_WR(q, Q_COAL, JICE_QFIELD(Q_COAL, COUNT, count) | JICE_QFIELD(Q_COAL, TIMEOUT, timeout));
    return 0;
}

int jice_queue_prot(struct jice_queue *q, unsigned axprot)
{
    if (q == NULL || axprot > JICE__QX__Q_PROT__AXPROT_bm) {
        return -JICE_EINVAL;
    }
    Q_WR(q, Q_PROT, JICE_QFIELD(Q_PROT, AXPROT, axprot));
    return 0;
}

unsigned jice_space(const struct jice_queue *q)
{
    return (1u << q->log2) - (uint16_t)(q->prod - q->done);
}

int jice_post(struct jice_queue *q, const struct jice_desc *d)
{
    uint16_t size;
    unsigned slot;

    if (q == NULL || d == NULL) {
        return -JICE_EINVAL;
    }
    size = (uint16_t)(1u << q->log2);
    /* A slot is free once software has taken the completion of its previous descriptor */
    if ((uint16_t)(q->prod - q->done) >= size) {
        return -JICE_EBUSY;
    }
    slot = q->prod & (size - 1u);
    ring_write(q, q->desc_bus + (uint64_t)slot * sizeof(*d), q->desc + slot, d, sizeof(*d));
    q->prod = (uint16_t)(q->prod + 1u);
    return 0;
}

int jice_doorbell(struct jice_queue *q)
{
    if (q == NULL) {
        return -JICE_EINVAL;
    }
    plat_barrier(q->dev, JICE_BARRIER_WMB);
    Q_WR(q, Q_PROD, JICE_QFIELD(Q_PROD, IDX, q->prod));
    /* A refused write (PSLVERR) leaves Q_PROD as it was; the read is ordered after the write
     * (same device), so it returns the value the engine kept */
    if ((uint16_t)JICE_QGET(Q_PROD, IDX, Q_RD(q, Q_PROD)) != q->prod) {
        return -JICE_EBUSY;
    }
    return 0;
}

int jice_poll(struct jice_queue *q, struct jice_cpl *out, uint16_t *idx)
{
    unsigned slot;

    if (q == NULL || out == NULL) {
        return -JICE_EINVAL;
    }
    if (q->done == q->prod) {
        return 0;
    }
    slot = q->done & ((1u << q->log2) - 1u);
    ring_read(q, q->cpl_bus + (uint64_t)slot * sizeof(*out), q->cpl + slot, out, sizeof(*out));
    if (JICE_CPL_PHASE(out->info) != JICE_CPL_PHASE_OF(q->done, q->log2)) {
        return 0;
    }
    /* The record is complete (one 16-byte write); later reads of the job's data follow it */
    plat_barrier(q->dev, JICE_BARRIER_RMB);
    if (idx != NULL) {
        *idx = q->done;
    }
    q->done = (uint16_t)(q->done + 1u);
    return 1;
}

unsigned jice_take_lost(struct jice_queue *q, unsigned max, jice_cpl_fn fn, void *arg)
{
    uint16_t        hw_cpl;
    unsigned        n = 0;
    struct jice_cpl c;
    uint16_t        idx;

    if (q == NULL) {
        return 0;
    }
    hw_cpl = (uint16_t)JICE_QGET(Q_CPL, IDX, Q_RD(q, Q_CPL));
    plat_barrier(q->dev, JICE_BARRIER_RMB);
    /* Records counted in CPL are in memory unless their write failed */
    while (q->done != hw_cpl && n < max) {
        if (jice_poll(q, &c, &idx) == 1) {
            if (fn != NULL) {
                fn(arg, q, idx, &c);
            }
            continue;
        }
        c.info   = (uint64_t)JICE_ST_WR_ERR | ((uint64_t)q->qid << 16) |
                   ((uint64_t)q->done << 32) |
                   ((uint64_t)JICE_CPL_PHASE_OF(q->done, q->log2) << JICE_CPL_PHASE_BIT);
        c.cookie = 0u;
        if (fn != NULL) {
            fn(arg, q, q->done, &c);
        }
        /* The slot kept its old content, whose phase is the one of the next lap's record: it
         * is rewritten before the slot is free to post into (q->done moves past it) */
        slot_pass_over(q, q->done);
        q->done = (uint16_t)(q->done + 1u);
        n++;
    }
    return n;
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

int jice_list_build(struct jice_list_entry *list, const uint64_t *ptr, const unsigned *len,
                    unsigned n, unsigned *total)
{
    unsigned i;
    unsigned sum = 0;

    if (list == NULL || ptr == NULL || len == NULL || n == 0u || n > JICE_LIST_MAX_ENTRIES) {
        return -JICE_EINVAL;
    }
    for (i = 0; i < n; i++) {
        if (len[i] == 0u || len[i] > JICE_LIST_LEN_MAX) {
            return -JICE_EINVAL;
        }
        sum += len[i];
        list[i].ptr = ptr[i];
        list[i].len = len[i];
    }
    if (sum > JICE_LIST_LEN_MAX) {
        return -JICE_EINVAL;
    }
    if (total != NULL) {
        *total = sum;
    }
    return 0;
}

int jice_desc_gather(struct jice_desc *d, unsigned ctx, int decrypt, int gmac, int irq,
                     const uint8_t *iv, unsigned iv_len, uint64_t iv_bus, uint64_t aad_list_bus,
                     unsigned aad_len, uint64_t text_list_bus, unsigned text_len,
                     uint64_t out_list_bus, uint64_t tag_bus, unsigned tag_len, uint32_t cookie)
{
    int rc;

    if ((aad_len != 0u && (aad_list_bus % JICE_LIST_ALIGN) != 0u) ||
        (text_len != 0u && ((text_list_bus % JICE_LIST_ALIGN) != 0u ||
                            (out_list_bus % JICE_LIST_ALIGN) != 0u))) {
        return -JICE_EINVAL;
    }
    rc = jice_desc_compact(d, ctx, decrypt, gmac, irq, iv, iv_len, iv_bus, aad_list_bus, aad_len,
                           text_list_bus, text_len, out_list_bus, tag_bus, tag_len, cookie);
    if (rc == 0) {
        d->ctrl |= JICE_DESC_GATHER;
    }
    return rc;
}

int jice_desc_cmac(struct jice_desc *d, unsigned ctx, int verify, int gather, int irq,
                   uint64_t msg_bus, unsigned msg_len, uint64_t mac_bus, unsigned mac_len,
                   uint32_t cookie)
{
    if (d == NULL || ctx > 0xFFu || msg_len > 0xFFFFu || mac_len < JICE_MAC_MIN ||
        mac_len > JICE_MAC_MAX) {
        return -JICE_EINVAL;
    }
    if (gather && msg_len != 0u && (msg_bus % JICE_LIST_ALIGN) != 0u) {
        return -JICE_EINVAL;
    }
    memset(d, 0, sizeof(*d));
    /* IV_LEN and AAD_LEN stay 0; words 2, 4, 6 and 7 are ignored by the engine */
    d->ctrl = JICE_DESC_CTX(ctx) | JICE_DESC_CMAC | JICE_DESC_TAG_LEN(mac_len) |
              JICE_DESC_TEXT_LEN(msg_len);
    if (verify) {
        d->ctrl |= JICE_DESC_DIR_DEC;
    }
    if (gather) {
        d->ctrl |= JICE_DESC_GATHER;
    }
    if (irq) {
        d->ctrl |= JICE_DESC_IRQ;
    }
    d->cookie = cookie;
    d->text   = msg_bus;
    d->tag    = mac_bus;
    return 0;
}

uint32_t jice_irq_status(const struct jice_dev *dev)
{
    return jice_rd32(dev, JICE_REG(IRQ_STATUS));
}

void jice_irq_clear(const struct jice_dev *dev, uint32_t bits)
{
    jice_wr32(dev, JICE_REG(IRQ_STATUS), bits);
}

void jice_irq_enable(const struct jice_dev *dev, uint32_t bits)
{
    jice_wr32(dev, JICE_REG(IRQ_ENABLE), bits);
}

uint32_t jice_irq_service(struct jice_dev *dev, struct jice_queue *const qs[], unsigned nq,
                          jice_cpl_fn fn, void *arg, unsigned *taken)
{
    uint32_t        status;
    unsigned        n = 0;
    unsigned        i;
    struct jice_cpl c;
    uint16_t        idx;

    status = jice_irq_status(dev);
    if (status != 0u) {
        /* Clear first: the coalescing of a queue restarts here, so a completion written after
         * this point raises the interrupt again, and every one before it is in Q_CPL below */
        jice_irq_clear(dev, status);
    }
    for (i = 0; i < nq; i++) {
        if (qs[i] == NULL) {
            continue;
        }
        if ((status & JICE_IRQ_CPL(qs[i]->qid)) != 0u) {
            while (jice_poll(qs[i], &c, &idx) == 1) {
                if (fn != NULL) {
                    fn(arg, qs[i], idx, &c);
                }
                n++;
            }
        }
        if ((status & JICE_IRQ_ERR) != 0u) {
            n += jice_take_lost(qs[i], 1u << qs[i]->log2, fn, arg);
        }
    }
    if (taken != NULL) {
        *taken = n;
    }
    return status;
}

void jice_inl_pn_threshold(const struct jice_dev *dev, uint32_t pn)
{
    jice_wr32(dev, JICE_REG(INL_PN_THRESH), JICE_FIELD(INL_PN_THRESH, THRESH, pn));
}

/* The upper half first: while it is being raised the threshold is never briefly lower than
 * both the old and the new value */
void jice_inl_xpn_threshold(const struct jice_dev *dev, uint64_t pn)
{
    jice_wr32(dev, JICE_REG(INL_XPN_THRESH_HI),
              JICE_FIELD(INL_XPN_THRESH_HI, THRESH, (uint32_t)(pn >> 32)));
    jice_wr32(dev, JICE_REG(INL_XPN_THRESH_LO),
              JICE_FIELD(INL_XPN_THRESH_LO, THRESH, (uint32_t)pn));
}

int jice_inl_pn_event(const struct jice_dev *dev, unsigned *ctx)
{
    uint32_t v = jice_rd32(dev, JICE_REG(INL_PN_CTX));

    if (JICE_GET(INL_PN_CTX, VALID, v) == 0u) {
        return 0;
    }
    if (ctx != NULL) {
        *ctx = JICE_GET(INL_PN_CTX, CTX, v);
    }
    return 1;
}

void jice_inl_read_counters(const struct jice_dev *dev, struct jice_inl_counters *c)
{
    c->protect_ok  = jice_rd32(dev, JICE_REG(INL_PROTECTED));
    c->validate_ok = jice_rd32(dev, JICE_REG(INL_VALIDATED));
    c->icv_fail    = jice_rd32(dev, JICE_REG(INL_ICV_FAIL));
    c->replay_fail = jice_rd32(dev, JICE_REG(INL_REPLAY_FAIL));
    c->other_err   = jice_rd32(dev, JICE_REG(INL_ERR));
}

uint32_t jice_bus_stale(const struct jice_dev *dev)
{
    return jice_rd32(dev, JICE_REG(BUS_STALE));
}

uint32_t jice_ctx_ecc_corrected(const struct jice_dev *dev)
{
    return jice_rd32(dev, JICE_REG(CTX_ECC_CORR));
}

int jice_ctx_ecc_error(const struct jice_dev *dev, struct jice_ctx_ecc_err *e)
{
    uint32_t v = jice_rd32(dev, JICE_REG(CTX_ECC_ERR));

    if (JICE_GET(CTX_ECC_ERR, VALID, v) == 0u) {
        return 0;
    }
    if (e != NULL) {
        e->ctx       = JICE_GET(CTX_ECC_ERR, CTX, v);
        e->code_word = JICE_GET(CTX_ECC_ERR, CODE_WORD, v);
        e->pn_word   = JICE_GET(CTX_ECC_ERR, PN_WORD, v);
    }
    return 1;
}

int jice_err_info(const struct jice_dev *dev, struct jice_err_info *e)
{
    uint32_t info = jice_rd32(dev, JICE_REG(ERR_INFO));

    if (JICE_GET(ERR_INFO, VALID, info) == 0u) {
        return 0;
    }
    if (e != NULL) {
        e->status = JICE_GET(ERR_INFO, STATUS, info);
        e->detail = JICE_GET(ERR_INFO, DETAIL, info);
        e->queue  = JICE_GET(ERR_INFO, QUEUE, info);
        e->idx    = (uint16_t)JICE_GET(ERR_IDX, IDX, jice_rd32(dev, JICE_REG(ERR_IDX)));
    }
    return 1;
}
