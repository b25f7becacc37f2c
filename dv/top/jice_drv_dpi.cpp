// DPI-C glue of the driver test (top_driver): runs a program on the C driver of sw/ against
// jice_top in simulation.
//
// The program (drv_main) is a coroutine on a stack of its own. Register accesses and interrupt
// waits take simulated time, which a DPI export cannot (Verilator has no timing in exported
// tasks), so the driver's register hooks hand each one to the SystemVerilog side as the return
// value of jice_drv_resume() and continue when SystemVerilog calls jice_drv_resume() again with
// the result. Memory accesses take no time: the hooks call the exported functions directly,
// which is allowed because the coroutine only runs inside a jice_drv_resume() call. The jobs,
// their buffers and the ring memory come from the SystemVerilog test through exported
// functions; the completions go back to it for the scoreboard.
//
// The program: identify the engine, set up the queues the test asks for with their
// coalescing, enable the interrupts, then post jobs while the rings have room, ring the
// doorbells, wait for the interrupt and service it (jice_irq_service, completions found by their
// phase bit), until every job has its completion; then read the inline and stale-response
// counters, the error capture and the ECC counter, check the list builder's limits, and flush
// every queue (nothing may be dropped) and set it up again. Then the cases on queue 0 that the
// test gives jobs for (jice_test_driver.svh): a record write that fails, and a flush that drops
// descriptors, each followed by more jobs in the slots the driver passed over; and a doorbell
// that the engine refuses, which jice_doorbell must report, and which a second call rings. The
// platform barrier hook checks that every ring write is followed by a write barrier before the
// next register write.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <ucontext.h>

#include "jice_drv.h"

// Prototypes of the DPI-C import and the exports of the SystemVerilog test
// (jice_test_driver.svh), as Verilator declares them for the testbench top
#include "Vtb_jice_top__Dpi.h"

namespace {

// Requests to the SystemVerilog side (jice_drv_req_e of jice_test_driver.svh)
enum Req : int {
  kDone = 0,
  kApbRead = 1,
  kApbWrite = 2,
  kWaitIrq = 3,
  kWait = 4,
  kHoldRd = 5,
  kRefuseProd = 6
};

constexpr size_t kStackBytes = 1u << 20;
constexpr unsigned kIrqWaitCycles = 200000;  // APB cycles before the program gives up

ucontext_t g_sv_ctx;
ucontext_t g_drv_ctx;
bool g_started = false;
bool g_finished = false;
int g_req = kDone;
unsigned g_addr = 0;
unsigned g_data = 0;
unsigned g_rsp = 0;

void error(const char* fmt, unsigned a = 0, unsigned b = 0) {
  char msg[160];
  std::snprintf(msg, sizeof(msg), fmt, a, b);
  tb_drv_error(msg);
}

// One request that takes simulated time: back to SystemVerilog until it answers
unsigned request(int req, unsigned addr, unsigned data) {
  g_req = req;
  g_addr = addr;
  g_data = data;
  swapcontext(&g_drv_ctx, &g_sv_ctx);
  return g_rsp;
}

// Ring writes not yet ordered by a write barrier, and the barriers seen
bool g_ring_dirty = false;
unsigned g_wmb = 0;
unsigned g_rmb = 0;

// Platform hooks of the driver (struct jice_io)
uint32_t io_rd32(void*, uint32_t off) { return request(kApbRead, off, 0); }
void io_wr32(void*, uint32_t off, uint32_t val) {
  if (g_ring_dirty && (off == JICE_QREG(0, Q_PROD) ||
                       (off >= JICE_QREG(0, Q_PROD) &&
                        (off - JICE_QREG(0, Q_PROD)) % sizeof(jice_queue_regs_t) == 0))) {
    error("Q_PROD write 0x%x without a write barrier after the ring writes", off);
  }
  (void)request(kApbWrite, off, val);
}

void io_barrier(void*, jice_barrier kind) {
  if (kind == JICE_BARRIER_WMB) {
    g_ring_dirty = false;
    g_wmb++;
  } else {
    g_rmb++;
  }
}

void io_mem_wr(void*, uint64_t bus, const void* src, size_t n) {
  g_ring_dirty = true;
  if ((bus % 8) != 0 || (n % 8) != 0) {
    error("memory write of %u bytes at a misaligned address (low bits %u)", unsigned(n),
          unsigned(bus % 8));
    return;
  }
  for (size_t i = 0; i < n; i += 8) {
    uint64_t w;
    std::memcpy(&w, static_cast<const uint8_t*>(src) + i, 8);  // little-endian host
    tb_mem_write64(bus + i, w);
  }
}

void io_mem_rd(void*, uint64_t bus, void* dst, size_t n) {
  if ((bus % 8) != 0 || (n % 8) != 0) {
    error("memory read of %u bytes at a misaligned address (low bits %u)", unsigned(n),
          unsigned(bus % 8));
    return;
  }
  for (size_t i = 0; i < n; i += 8) {
    uint64_t w = tb_mem_read64(bus + i);
    std::memcpy(static_cast<uint8_t*>(dst) + i, &w, 8);
  }
}

struct Program {
  jice_io io{io_rd32, io_wr32, io_mem_wr, io_mem_rd, io_barrier, nullptr, nullptr, nullptr};
  jice_dev dev{};
  jice_queue queues[JICE_MAX_QUEUES]{};
  jice_queue* qptr[JICE_MAX_QUEUES]{};
  unsigned nq = 0;
  unsigned outstanding = 0;
  unsigned completions = 0;
  unsigned irqs = 0;
  unsigned waits = 0;
};

Program g_prog;

void on_completion(void* arg, jice_queue* q, uint16_t idx, const jice_cpl* c) {
  Program* p = static_cast<Program*>(arg);
  tb_completion(q->qid, idx, c->info, c->cookie);
  if (p->outstanding == 0) {
    error("completion of queue %u index %u with no job outstanding", q->qid, idx);
  } else {
    p->outstanding--;
  }
  p->completions++;
}

// A completion taken by a flush of an idle queue (there must be none)
void on_flushed(void* arg, jice_queue*, uint16_t, const jice_cpl*) {
  ++*static_cast<unsigned*>(arg);
}

// A job from the test: its descriptor built by the driver
struct Job {
  unsigned id, q;
  jice_desc desc;
};

bool next_job(Job* j) {
  unsigned ctx, dir, gmac, irq, iv_len, aad_len, text_len, tag_len, cookie;
  unsigned long long iv_lo, iv_hi, iv_bus, aad_bus, text_bus, out_bus, tag_bus;
  if (!tb_next_job(&j->id, &j->q, &ctx, &dir, &gmac, &irq, &iv_len, &iv_lo, &iv_hi, &iv_bus,
                   &aad_bus, &aad_len, &text_bus, &text_len, &out_bus, &tag_bus, &tag_len,
                   &cookie)) {
    return false;
  }
  uint8_t iv[16];
  for (unsigned i = 0; i < 8; i++) {
    iv[i] = uint8_t(iv_lo >> (8 * i));
    iv[8 + i] = uint8_t(iv_hi >> (8 * i));
  }
  int rc = jice_desc_compact(&j->desc, ctx, int(dir), int(gmac), int(irq), iv, iv_len, iv_bus,
                             aad_bus, aad_len, text_bus, text_len, out_bus, tag_bus, tag_len,
                             cookie);
  if (rc != 0) error("jice_desc_compact refused job %u (%u)", j->id, unsigned(-rc));
  return true;
}

// The list builder: limits of the programming model ("Descriptor": 1 to 8 entries, lengths
// 1..65535, their sum at most 65535) and the gather descriptor's form bit
void check_lists() {
  jice_list_entry l[JICE_LIST_MAX_ENTRIES + 1];
  uint64_t ptr[JICE_LIST_MAX_ENTRIES + 1];
  unsigned len[JICE_LIST_MAX_ENTRIES + 1];
  unsigned total = 0;
  for (unsigned i = 0; i <= JICE_LIST_MAX_ENTRIES; i++) {
    ptr[i] = 0x1000u * (i + 1);
    len[i] = 100u + i;
  }
  if (jice_list_build(l, ptr, len, JICE_LIST_MAX_ENTRIES, &total) != 0 || total != 828 ||
      l[7].ptr != 0x8000u || l[7].len != 107u) {
    error("list of eight entries refused or wrong (total %u)", total);
  }
  if (jice_list_build(l, ptr, len, JICE_LIST_MAX_ENTRIES + 1, &total) == 0) {
    error("list of nine entries accepted");
  }
  len[0] = 0;
  if (jice_list_build(l, ptr, len, 1, &total) == 0) error("zero-length entry accepted");
  len[0] = 0xFFFFu;
  if (jice_list_build(l, ptr, len, 1, &total) != 0) error("entry of 65535 bytes refused");
  if (jice_list_build(l, ptr, len, 2, &total) == 0) error("list sum above 65535 accepted");
  jice_desc d;
  uint8_t iv[12] = {};
  if (jice_desc_gather(&d, 0, 0, 0, 0, iv, 12, 0, 0x100, 16, 0x200, 32, 0x300, 0x400, 16, 7) != 0 ||
      (d.ctrl & JICE_DESC_GATHER) == 0 || d.aad != 0x100 || d.out != 0x300) {
    error("gather descriptor refused or wrong");
  }
  if (jice_desc_gather(&d, 0, 0, 0, 0, iv, 12, 0, 0x108, 16, 0x200, 32, 0x300, 0x400, 16, 7) == 0) {
    error("gather descriptor with a misaligned list accepted");
  }
}

// Post the next job of the test into q (error and false when there is none or no room)
bool post_next(Program& p, jice_queue* q) {
  Job job;
  if (!next_job(&job)) {
    error("the test gave no job for queue %u", q->qid);
    return false;
  }
  uint16_t idx = q->prod;
  int rc = jice_post(q, &job.desc);
  if (rc != 0) {
    error("jice_post on queue %u: %u", q->qid, unsigned(-rc));
    return false;
  }
  tb_job_posted(job.id, idx);
  p.outstanding++;
  return true;
}

// Ring the doorbell of q; a refusal is an error of the run
void ring(jice_queue* q) {
  int rc = jice_doorbell(q);
  if (rc != 0) error("jice_doorbell of queue %u refused (%u)", q->qid, unsigned(-rc));
}

// Sleep on the interrupt and service it (false: no interrupt in time)
bool serve_irq(Program& p, uint32_t* st) {
  if (!request(kWaitIrq, 0, kIrqWaitCycles)) {
    error("no interrupt within %u APB cycles, %u jobs outstanding", kIrqWaitCycles,
          p.outstanding);
    return false;
  }
  unsigned taken = 0;
  *st = jice_irq_service(&p.dev, p.qptr, p.nq, on_completion, &p, &taken);
  return true;
}

// Queue 0 on new rings of 2^log2 entries, every completion raising the interrupt
bool case_queue(Program& p, unsigned log2) {
  unsigned long long dbase, cbase;
  tb_case_ring(log2, &dbase, &cbase);
  jice_queue* q = &p.queues[0];
  int rc = jice_queue_enable(q, 0);
  if (rc == 0) rc = jice_queue_setup(q, &p.dev, 0, log2, nullptr, dbase, nullptr, cbase, 1);
  if (rc == 0) rc = jice_queue_coalesce(q, 0, 0);
  if (rc == 0) rc = jice_queue_enable(q, 1);
  if (rc != 0) error("set-up of queue 0 for a case: %u", unsigned(-rc));
  return rc == 0;
}

// A record write that fails in a ring of 4, that of job 1: jobs 0 to 3, taken by PHASE and, for
// job 1, through jice_take_lost; job 4; then job 5 into job 1's slot with descriptor reads held,
// and the interrupt of job 4 served: nothing may be taken for job 5 before its descriptor is read
void case_lost_record(Program& p) {
  if (!case_queue(p, 2)) return;
  jice_queue* q = &p.queues[0];
  // the set-up takes the queue's indices where the engine left them: job i has index base + i,
  // so job 1's record is in ring slot (base + 1) mod 4, the slot job 5 is posted into
  const uint16_t base = q->done;
  if (tb_case_begin(1, (base + 1u) & 3u) == 0) return;
  for (unsigned i = 0; i < 4; i++) {
    if (!post_next(p, q)) return;
  }
  ring(q);
  uint32_t st = 0;
  bool err_seen = false;
  while (p.outstanding != 0) {
    if (!serve_irq(p, &st)) return;
    err_seen = err_seen || (st & JICE_IRQ_ERR) != 0;
  }
  if (!err_seen) error("lost record: IRQ_STATUS.ERR never set");
  if (!post_next(p, q)) return;
  ring(q);
  if (!request(kWaitIrq, 0, kIrqWaitCycles)) {
    error("lost record: no interrupt for job 4");
    return;
  }
  request(kHoldRd, 0, 1);
  if (!post_next(p, q)) return;
  ring(q);
  request(kWait, 0, 200);
  if (!serve_irq(p, &st)) return;
  if (uint16_t(q->done - base) != 5) {
    error("lost record: %u completions taken with the descriptor of job 5 unread (5 due)",
          unsigned(uint16_t(q->done - base)));
  }
  request(kHoldRd, 0, 0);
  while (p.outstanding != 0) {
    if (!serve_irq(p, &st)) return;
  }
}

// Wait for the next completion of q by polling its PHASE (false: none in time)
bool poll_one(Program& p, jice_queue* q) {
  jice_cpl c;
  uint16_t idx = 0;
  for (unsigned n = 0; n < 2000; n++) {
    if (jice_poll(q, &c, &idx) == 1) {
      on_completion(&p, q, idx, &c);
      return true;
    }
    request(kWait, 0, 20);
  }
  error("queue %u: no completion for index %u", q->qid, unsigned(q->done));
  return false;
}

// A flush that drops descriptors (ring of 16, sixteen jobs), then forty jobs one at a time
// after jice_queue_enable
void case_flush(Program& p) {
  if (!case_queue(p, 4) || tb_case_begin(2, 0) == 0) return;
  jice_queue* q = &p.queues[0];
  for (unsigned i = 0; i < 16; i++) {
    if (!post_next(p, q)) return;
  }
  ring(q);
  jice_dropped d{};
  int rc = jice_queue_flush(q, 100000, on_completion, &p, &d);
  if (rc != 0) {
    error("flush: rc %u", unsigned(-rc));
    return;
  }
  if (d.count == 0) error("flush: nothing dropped, the case is not exercised");
  tb_dropped(q->qid, d.first, d.count);
  if (p.outstanding < d.count) {
    error("flush: %u dropped of %u outstanding", d.count, p.outstanding);
    return;
  }
  p.outstanding -= d.count;
  jice_queue_enable(q, 1);
  for (unsigned i = 0; i < 40; i++) {
    if (!post_next(p, q)) return;
    ring(q);
    if (!poll_one(p, q)) return;
  }
  jice_irq_clear(&p.dev, jice_irq_status(&p.dev));
}

// A doorbell the engine refuses (the test turns the next Q_PROD write into an overrun, which
// ends with PSLVERR): jice_doorbell returns -JICE_EBUSY and keeps the job posted, and the next
// jice_doorbell rings it
void case_refused_doorbell(Program& p) {
  if (tb_case_begin(3, 0) == 0) return;
  jice_queue* q = &p.queues[0];
  uint16_t prod = q->prod;
  if (!post_next(p, q)) return;
  request(kRefuseProd, 0, 0);
  int rc = jice_doorbell(q);
  if (rc != -JICE_EBUSY || q->prod != uint16_t(prod + 1)) {
    error("refused doorbell: jice_doorbell returned %d, %u posted", rc,
          unsigned(uint16_t(q->prod - prod)));
  }
  ring(q);
  poll_one(p, q);
  jice_irq_clear(&p.dev, jice_irq_status(&p.dev));
}

void drv_main() {
  Program& p = g_prog;
  int rc = jice_init(&p.dev, nullptr, &p.io);
  if (rc != 0) {
    error("jice_init: %u", unsigned(-rc));
  } else {
    p.nq = p.dev.queues;
    uint32_t irq_bits = JICE_IRQ_ERR | JICE_IRQ_AUTH;
    for (unsigned q = 0; q < p.nq; q++) {
      unsigned log2, count, timeout, weight;
      unsigned long long dbase, cbase;
      tb_queue_cfg(q, &log2, &count, &timeout, &weight, &dbase, &cbase);
      rc = jice_queue_setup(&p.queues[q], &p.dev, q, log2, nullptr, dbase, nullptr, cbase,
                            weight);
      if (rc == 0) rc = jice_queue_coalesce(&p.queues[q], count, timeout);
      if (rc == 0) rc = jice_queue_enable(&p.queues[q], 1);
      if (rc != 0) error("set-up of queue %u: %u", q, unsigned(-rc));
      p.qptr[q] = &p.queues[q];
      irq_bits |= JICE_IRQ_CPL(q);
    }
    jice_irq_enable(&p.dev, irq_bits);
    jice_enable(&p.dev, 1);

    Job job;
    bool have = next_job(&job);
    while (have || p.outstanding != 0) {
      // post while the rings have room, then ring the doorbells of the queues posted to
      bool rung[JICE_MAX_QUEUES] = {};
      while (have) {
        jice_queue* q = &p.queues[job.q];
        if (jice_space(q) == 0) break;
        uint16_t idx = q->prod;
        rc = jice_post(q, &job.desc);
        if (rc != 0) {
          error("jice_post on queue %u: %u", job.q, unsigned(-rc));
          break;
        }
        tb_job_posted(job.id, idx);
        rung[job.q] = true;
        p.outstanding++;
        have = next_job(&job);
      }
      for (unsigned q = 0; q < p.nq; q++) {
        if (rung[q]) ring(&p.queues[q]);
      }
      // sleep on the interrupt, then service it
      p.waits++;
      if (!request(kWaitIrq, 0, kIrqWaitCycles)) {
        error("no interrupt within %u APB cycles, %u jobs outstanding", kIrqWaitCycles,
              p.outstanding);
        break;
      }
      unsigned taken = 0;
      uint32_t st = jice_irq_service(&p.dev, p.qptr, p.nq, on_completion, &p, &taken);
      if ((st & JICE_IRQ_CPL_ALL) != 0) p.irqs++;
      if ((st & JICE_IRQ_ERR) != 0) error("IRQ_STATUS.ERR set (status 0x%03x)", st);
    }
    jice_inl_counters c;
    jice_inl_read_counters(&p.dev, &c);
    if (c.protect_ok || c.validate_ok || c.icv_fail || c.replay_fail || c.other_err) {
      error("inline counters not zero without inline traffic");
    }
    unsigned ctx;
    if (jice_inl_pn_event(&p.dev, &ctx)) error("INL_PN_CTX valid (context %u)", ctx);
    if (jice_bus_stale(&p.dev) != 0) error("BUS_STALE %u", jice_bus_stale(&p.dev));
    struct jice_err_info e;
    if (jice_err_info(&p.dev, &e)) error("ERR_INFO valid (status %u)", e.status);
    if (jice_ctx_ecc_corrected(&p.dev) != 0) error("CTX_ECC_CORR not zero");
    check_lists();
    if (g_rmb < p.completions) error("%u read barriers for %u completions", g_rmb, p.completions);
    // Flush every queue (nothing left to drop) and set it up again on the same rings
    for (unsigned q = 0; q < p.nq; q++) {
      jice_dropped d{};
      unsigned got = 0;
      rc = jice_queue_flush(&p.queues[q], 1000, on_flushed, &got, &d);
      if (rc != 0 || d.count != 0 || got != 0) {
        error("flush of idle queue %u: rc %u", q, unsigned(-rc));
        error("flush of idle queue: %u dropped, %u completions", d.count, got);
      }
      rc = jice_queue_setup(&p.queues[q], &p.dev, q, p.queues[q].log2, nullptr,
                            p.queues[q].desc_bus, nullptr, p.queues[q].cpl_bus, 1);
      if (rc != 0) error("set-up of queue %u after its flush: %u", q, unsigned(-rc));
    }
    case_lost_record(p);
    case_flush(p);
    case_refused_doorbell(p);
  }
  tb_drv_done(p.irqs, p.completions, p.waits);
  g_finished = true;
  request(kDone, 0, 0);
}

}  // namespace

// Runs the program until its next request; the first call starts it. Returns the request
// (kDone when the program has ended) with its address and data.
extern "C" int jice_drv_resume(unsigned rsp, unsigned* addr, unsigned* data) {
  if (g_finished) {
    *addr = 0;
    *data = 0;
    return kDone;
  }
  g_rsp = rsp;
  if (!g_started) {
    g_started = true;
    getcontext(&g_drv_ctx);
    g_drv_ctx.uc_stack.ss_sp = std::malloc(kStackBytes);
    g_drv_ctx.uc_stack.ss_size = kStackBytes;
    g_drv_ctx.uc_link = &g_sv_ctx;
    makecontext(&g_drv_ctx, drv_main, 0);
  }
  swapcontext(&g_sv_ctx, &g_drv_ctx);
  *addr = g_addr;
  *data = g_data;
  return g_req;
}
