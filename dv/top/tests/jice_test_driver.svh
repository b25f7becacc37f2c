// top_driver: the C driver of sw/ (compiled with gcc -Wall -Wextra -Werror) runs a program
// against jice_top through DPI-C (dv/top/jice_drv_dpi.cpp). The program sets up every queue of
// the configuration with the coalescing the test gives it, builds the descriptors of the test's
// jobs with jice_desc_compact and posts them into the testbench memory, rings the doorbells,
// sleeps on irq_o and services each interrupt (clear, then take the completions of the queues
// whose CPL bit was set), until every job has completed. This side gives it APB accesses
// (through the requests jice_drv_resume returns), memory accesses and the jobs (DPI exports),
// compares every descriptor the driver wrote with the job's own, and hands every completion
// record to the scoreboard, which checks the job against the reference model.
// Checks besides the scoreboard: every job completed once, through the interrupt path; the
// coalescing took fewer interrupts than completions; no Q_PROD write refused (PSLVERR); no driver
// error. +b_lat=N gives every write response N core cycles after its data (1 by default);
// +ring_mix gives queue q a ring of 2^(2 + q mod 4) entries (else +ring_log2, 3 by default).
// Then two cases on queue 0 (+cases=0 leaves them out), each slot checked when the driver posts
// into it (its PHASE must be the opposite of the job's record; a slot that is not is reported
// and left as it is, so that the driver takes what it finds):
// - lost record: a ring of 4, jobs 0 to 3 with an error response to the record write of index
//   1 (taken through jice_take_lost); job 4 completes, then descriptor reads are held, job 5 is
//   posted into slot 1 and the interrupt of job 4 is served: nothing may be taken for index 5
//   before its descriptor was read; then reads resume and job 5 completes.
// - flush: a ring of 16, sixteen jobs of 1,000 to 2,000 bytes, jice_queue_flush at once after
//   the doorbell (it must drop some), their drop checked, jice_queue_enable, then forty jobs one
//   at a time with jice_post, jice_doorbell and jice_poll.
// - refused doorbell: the next Q_PROD write is sent as an overrun (PROD + 256), which the engine
//   refuses with PSLVERR; jice_doorbell must report it and keep the job posted, and its next
//   call rings the job, which completes.
// ---------------------------------------------------------------------------------------------
// DPI-C interface of the driver program (dv/top/jice_drv_dpi.cpp)
// ---------------------------------------------------------------------------------------------
typedef enum int {
  DRV_DONE      = 0,
  DRV_APB_READ  = 1,
  DRV_APB_WRITE = 2,
  DRV_WAIT_IRQ  = 3,
  DRV_WAIT      = 4,  // data: APB cycles
  DRV_HOLD_RD   = 5,  // data: 1 holds every AR (no read accepted), 0 resumes
  DRV_REFUSE    = 6   // the next Q_PROD write is sent as an overrun, which the engine refuses
} jice_drv_req_e;

typedef class jice_test_driver;
jice_test_driver drv_test;  // the running test, for the exported functions

import "DPI-C" context function int jice_drv_resume(
  input int unsigned rsp,
  output int unsigned addr,
  output int unsigned data
);

class jice_test_driver extends jice_test_base;

  int unsigned num_jobs;
  int unsigned ring_log2;
  jice_job jobs[$];
  int unsigned next;
  longint unsigned dbase[SpecNumQueues];
  longint unsigned cbase[SpecNumQueues];
  int unsigned qlog2[SpecNumQueues];
  int unsigned completed;
  int unsigned drv_irqs;
  int unsigned drv_completions;
  int unsigned drv_waits;
  bit done;
  int unsigned avail;  // jobs the program may take (the cases add theirs when they start)
  int unsigned b_lat;
  bit ring_mix;
  int unsigned cases;
  int unsigned saved_ar_pct;
  int unsigned err_slot;  // ring slot of the failing record write of the lost-record case
  bit refuse_prod;

  function new(jice_env env);
    super.new("top_driver", env);
    max_cycles = 3_000_000;
    num_jobs   = 48;
    ring_log2  = 3;
    next       = 0;
    completed  = 0;
    done       = 1'b0;
    b_lat      = 1;
    cases      = 1;
  endfunction

  // Coalescing of queue q: COUNT, TIMEOUT (core cycles); every queue that waits for more than
  // one completion has a time-out, so the last jobs of a queue always raise the interrupt
  static function void coal_of(int unsigned q, output int unsigned count,
                               output int unsigned timeout);
    case (q % 4)
      0: begin
        count   = 4;
        timeout = 2000;
      end
      1: begin
        count   = 0;
        timeout = 0;
      end
      2: begin
        count   = 8;
        timeout = 5000;
      end
      default: begin
        count   = 3;
        timeout = 1000;
      end
    endcase
  endfunction

  virtual task body();
    void'($value$plusargs("jobs=%d", num_jobs));
    void'($value$plusargs("ring_log2=%d", ring_log2));
    void'($value$plusargs("b_lat=%d", b_lat));
    void'($value$plusargs("cases=%d", cases));
    ring_mix = $test$plusargs("ring_mix");
    env.reset();
    env.slv.b_lat_min = b_lat;
    env.slv.b_lat_max = b_lat;
    install_keys(8);
    for (int unsigned i = 0; i < num_jobs; i++) begin
      jice_job     j;
      int unsigned kind;
      int unsigned tags[$] = '{4, 8, 12, 13, 14, 15, 16};
      kind = $urandom_range(99);
      j = new_job($urandom_range(SpecNumQueues - 1), 8'($urandom_range(7)), 1'b0,
                  ($urandom_range(1) == 0) ? 12 : $urandom_range(64, 1), rand_len(300),
                  rand_len(600), tags[$urandom_range(tags.size() - 1)], kind >= 85);
      if (j.gmac) j.text.delete();
      if (kind >= 50 && kind < 85) make_decrypt(j, kind >= 80);
      j.irq = 1'b1;
      j.build(env.mem, env.alloc);
      jobs.push_back(j);
    end
    avail    = jobs.size();
    drv_test = this;
    run_program();
    if (!done) jice_env_report::error("the driver program did not finish");
    if (completed + env.sb.dropped != jobs.size() || env.sb.outstanding() != 0) begin
      jice_env_report::error($sformatf(
                             "%0d of %0d jobs completed, %0d dropped, %0d outstanding",
                             completed,
                             jobs.size(),
                             env.sb.dropped,
                             env.sb.outstanding()
                             ));
    end
    if (drv_irqs == 0 || drv_irqs >= drv_completions) begin
      jice_env_report::error(
        $sformatf("coalescing: %0d interrupts for %0d completions", drv_irqs, drv_completions));
    end
    jice_env_report::info($sformatf(
                          "driver: %0d jobs, %0d completions in %0d interrupts (%0d waits)",
                          num_jobs,
                          drv_completions,
                          drv_irqs,
                          drv_waits
                          ));
  endtask

  // Serve the program's requests until it ends
  task run_program();
    int unsigned rsp;
    int unsigned addr;
    int unsigned data;
    int          req;
    rsp = 0;
    forever begin
      req = jice_drv_resume(rsp, addr, data);
      if (req == DRV_DONE) break;
      case (req)
        DRV_APB_READ: begin
          bit [31:0] v;
          env.apb.read(12'(addr), v);
          rsp = v;
        end
        DRV_APB_WRITE: begin
          if (refuse_prod && (addr - jice_sw::qreg(
              0, jice_sw::QProd
            )) % 12'h40 == 0 && addr >= jice_sw::qreg(
              0, jice_sw::QProd
            )) begin
            refuse_prod = 1'b0;
            env.apb.write(12'(addr), data + 32'h100, 1'b1);
          end else begin
            env.apb.write(12'(addr), data);
          end
          rsp = 0;
        end
        DRV_REFUSE: begin
          refuse_prod = 1'b1;
          rsp         = 0;
        end
        DRV_WAIT_IRQ: begin
          int unsigned n;
          for (n = 0; n < data && !env.apb_vif.cb.irq; n++) @(env.apb_vif.cb);
          rsp = env.apb_vif.cb.irq;
        end
        DRV_WAIT: begin
          repeat (data) @(env.apb_vif.cb);
          rsp = 0;
        end
        DRV_HOLD_RD: begin
          case_reads(data != 0);
          rsp = 0;
        end
        default: begin
          jice_env_report::error($sformatf("driver program: unknown request %0d", req));
          break;
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Services of the DPI exports
  // ---------------------------------------------------------------------------------------------
  function void queue_cfg(int unsigned q, output int unsigned log2, output int unsigned count,
                          output int unsigned timeout, output int unsigned weight,
                          output longint unsigned db, output longint unsigned cb);
    if (q >= SpecNumQueues) begin
      jice_env_report::error($sformatf("driver asks for queue %0d", q));
      q = 0;
    end
    coal_of(q, count, timeout);
    log2   = ring_mix ? 2 + q % 4 : ring_log2;
    weight = 1 + q % 4;
    db     = env.ring_alloc.alloc(DescBytes << log2, 4096, 64 * $urandom_range(63));
    cb     = env.ring_alloc.alloc(CplBytes << log2, 16, 16 * $urandom_range(15));
    void'(env.mem.add_wr_region(cb, CplBytes << log2, "completion ring"));
    dbase[q] = db;
    cbase[q] = cb;
    qlog2[q] = log2;
  endfunction

  // New rings of 2^log2 entries for queue 0, for a case
  function void case_ring(int unsigned log2, output longint unsigned db,
                          output longint unsigned cb);
    db       = env.ring_alloc.alloc(DescBytes << log2, 4096, 64 * $urandom_range(63));
    cb       = env.ring_alloc.alloc(CplBytes << log2, 16, 16 * $urandom_range(15));
    void'(env.mem.add_wr_region(cb, CplBytes << log2, "completion ring"));
    dbase[0] = db;
    cbase[0] = cb;
    qlog2[0] = log2;
  endfunction

  // The jobs of a case on queue 0: c = 1 the lost record (six 64-byte encryptions, an error
  // response to the record write of ring slot slot_i), c = 2 the flush (sixteen jobs of 1,000
  // to 2,000 bytes, then forty of up to 256 bytes), c = 3 the refused doorbell (one 64-byte
  // encryption); returns their number (0: the cases are off)
  function int unsigned case_begin(int unsigned c, int unsigned slot_i);
    int unsigned n;
    if (cases == 0) return 0;
    n = (c == 1) ? 6 : (c == 2) ? 56 : 1;
    for (int unsigned i = 0; i < n; i++) begin
      jice_job j;
      int unsigned len;
      len = (c != 2) ? 64 : (i < 16) ? $urandom_range(2000, 1000) : $urandom_range(256, 1);
      j   = new_job(0, 8'($urandom_range(7)), 1'b0, 12, 16, len);
      j.irq = 1'b1;
      j.build(env.mem, env.alloc);
      jobs.push_back(j);
    end
    if (c == 1) begin
      err_slot = slot_i;
      env.mem.add_wr_err(cbase[0] + CplBytes * err_slot, CplBytes);
    end
    avail = jobs.size();
    return n;
  endfunction

  // Descriptor reads held (1) or resumed (0); holding also ends the record write error of the
  // lost-record case, before the driver posts into that slot again
  function void case_reads(bit hold);
    if (hold) begin
      env.mem.remove_errs_at(cbase[0] + CplBytes * err_slot);
      saved_ar_pct         = env.slv.ar_ready_pct;
      env.slv.ar_ready_pct = 0;
    end else begin
      env.slv.ar_ready_pct = saved_ar_pct;
    end
  endfunction

  // A flush of queue 0 dropped the descriptors first .. first + count - 1
  function void dropped(int unsigned q, int unsigned first, int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      if (env.sb.pending[q].size() == 0 || env.sb.pending[q][0].idx != 16'(first + k)) begin
        jice_env_report::error($sformatf(
                               "queue %0d: index %0d dropped, not the oldest job", q, first + k));
        return;
      end
      env.sb.check_dropped(q, env.sb.pending[q][0]);
    end
  endfunction

  function jice_job job_to_post(output int unsigned id);
    if (next >= avail) return null;
    id = next;
    return jobs[next++];
  endfunction

  // The driver wrote job id into slot idx of its ring: check the descriptor it built, then
  // hand the job to the scoreboard
  function void posted(int unsigned id, int unsigned idx);
    jice_job         j;
    jice_ref_bytes_t got;
    jice_ref_bytes_t exp;
    longint unsigned slot;
    if (id >= jobs.size()) begin
      jice_env_report::error($sformatf("driver posted unknown job %0d", id));
      return;
    end
    j           = jobs[id];
    slot        = longint'(idx) & ((64'd1 << qlog2[j.q]) - 1);
    j.idx       = idx;
    j.desc_addr = dbase[j.q] + slot * DescBytes;
    j.cpl_addr  = cbase[j.q] + slot * CplBytes;
    got         = env.mem.read_bytes(j.desc_addr, DescBytes);
    exp         = j.desc.to_bytes();
    if (got != exp) begin
      jice_env_report::error(
        $sformatf("job %0d: the driver's descriptor differs from %s", id, j.desc.sprint()));
    end
    // the driver prepared the slot (at set-up, or when it passed over a slot without a record):
    // its phase must be the opposite one; a slot that is not is left as the driver has it
    j.cpl_phase = jice_ref_spec::cpl_phase(16'(idx), qlog2[j.q]);
    if (!jice_scoreboard::is_stale_phase(
        env.mem.read_bytes(j.cpl_addr, CplBytes), j.cpl_phase
      )) begin
      jice_env_report::error($sformatf(
                             "job %0d: completion slot %0d (index %0d) shows the PHASE %s",
                             id,
                             slot,
                             idx,
                             "of its record before the engine wrote it"
                             ));
    end else begin
      env.mem.write_bytes(j.cpl_addr, jice_scoreboard::stale_record(j.cpl_phase));
    end
    j.post_cycle = env.sb.slv.now;
    env.sb.add(j);
  endfunction

  // A completion the driver took: the record it read, or one it built for a record write that
  // failed (jice_take_lost: ST_WR_ERR, its queue and index, cookie 0), whose slot the scoreboard
  // then checks as the engine left it (no record in it)
  function void completion(int unsigned q, int unsigned idx, longint unsigned w0,
                           longint unsigned w1);
    jice_ref_bytes_t rec;
    jice_ref_bytes_t slot;
    longint unsigned addr;
    for (int unsigned i = 0; i < 8; i++) rec.push_back(w0[8*i+:8]);
    for (int unsigned i = 0; i < 8; i++) rec.push_back(w1[8*i+:8]);
    addr = cbase[q] + (longint'(idx) & ((64'd1 << qlog2[q]) - 1)) * CplBytes;
    slot = env.mem.read_bytes(addr, CplBytes);
    if (!jice_ref_util::bytes_equal(rec, slot)) begin
      if (w0[7:0] != 8'(jice_ref_spec::ST_WR_ERR) || w0[23:16] != 8'(q) ||
          w0[47:32] != 16'(idx) || w1 != 0 ||
          !jice_scoreboard::is_stale_phase(
          slot, jice_ref_spec::cpl_phase(16'(idx), qlog2[q])
        )) begin
        jice_env_report::error($sformatf(
                               "queue %0d index %0d: driver's record %s is not the slot's %s %s",
                               q,
                               idx,
                               jice_ref_util::to_hex(
                                 rec
                               ),
                               jice_ref_util::to_hex(
                                 slot
                               ),
                               "nor one of a failed record write"
                               ));
      end
      rec = slot;
    end
    env.sb.check(q, 16'(idx), rec);
    completed++;
  endfunction

endclass : jice_test_driver

// Exported functions: services of the running test
export "DPI-C" function tb_queue_cfg;
export "DPI-C" function tb_next_job;
export "DPI-C" function tb_job_posted;
export "DPI-C" function tb_completion;
export "DPI-C" function tb_mem_write64;
export "DPI-C" function tb_mem_read64;
export "DPI-C" function tb_drv_error;
export "DPI-C" function tb_drv_info;
export "DPI-C" function tb_drv_done;
export "DPI-C" function tb_case_ring;
export "DPI-C" function tb_case_begin;
export "DPI-C" function tb_dropped;

function automatic void tb_queue_cfg(input int unsigned q, output int unsigned log2,
                                     output int unsigned count, output int unsigned timeout,
                                     output int unsigned weight, output longint unsigned dbase,
                                     output longint unsigned cbase);
  drv_test.queue_cfg(q, log2, count, timeout, weight, dbase, cbase);
endfunction

function automatic int tb_next_job(
  output int unsigned id, output int unsigned q, output int unsigned ctx, output int unsigned dir,
  output int unsigned gmac, output int unsigned irq, output int unsigned iv_len,
  output longint unsigned iv_lo, output longint unsigned iv_hi, output longint unsigned iv_bus,
  output longint unsigned aad_bus, output int unsigned aad_len, output longint unsigned text_bus,
  output int unsigned text_len, output longint unsigned out_bus, output longint unsigned tag_bus,
  output int unsigned tag_len, output int unsigned cookie);
  jice_job    j;
  bit [127:0] iv;
  j = drv_test.job_to_post(id);
  if (j == null) return 0;
  q      = j.q;
  ctx    = j.ctx;
  dir    = j.dir;
  gmac   = j.gmac;
  irq    = j.irq;
  iv_len = j.iv.size();
  iv     = '0;
  if (j.iv.size() <= IvInlineBytes) foreach (j.iv[i]) iv[8*i+:8] = j.iv[i];
  iv_lo    = iv[63:0];
  iv_hi    = iv[127:64];
  iv_bus   = j.iv_addr;
  aad_bus  = j.desc.aad_ptr;
  aad_len  = j.aad.size();
  text_bus = j.desc.text_ptr;
  text_len = j.text.size();
  out_bus  = j.desc.out_ptr;
  tag_bus  = j.desc.tag_ptr;
  tag_len  = j.tag_len;
  cookie   = j.cookie;
  return 1;
endfunction

function automatic void tb_job_posted(input int unsigned id, input int unsigned idx);
  drv_test.posted(id, idx);
endfunction

function automatic void tb_completion(input int unsigned q, input int unsigned idx,
                                      input longint unsigned w0, input longint unsigned w1);
  drv_test.completion(q, idx, w0, w1);
endfunction

function automatic void tb_mem_write64(input longint unsigned addr, input longint unsigned data);
  drv_test.env.mem.write_u64(addr, data);
endfunction

function automatic longint unsigned tb_mem_read64(input longint unsigned addr);
  return drv_test.env.mem.read_u64(addr);
endfunction

function automatic void tb_drv_error(input string msg);
  jice_env_report::error({"driver program: ", msg});
endfunction

function automatic void tb_drv_info(input string msg);
  jice_env_report::info({"driver program: ", msg});
endfunction

function automatic void tb_case_ring(input int unsigned log2, output longint unsigned dbase,
                                     output longint unsigned cbase);
  drv_test.case_ring(log2, dbase, cbase);
endfunction

function automatic int unsigned tb_case_begin(input int unsigned c, input int unsigned slot);
  return drv_test.case_begin(c, slot);
endfunction

function automatic void tb_dropped(input int unsigned q, input int unsigned first,
                                   input int unsigned count);
  drv_test.dropped(q, first, count);
endfunction

function automatic void tb_drv_done(input int unsigned irqs, input int unsigned completions,
                                    input int unsigned waits);
  drv_test.drv_irqs        = irqs;
  drv_test.drv_completions = completions;
  drv_test.drv_waits       = waits;
  drv_test.done            = 1'b1;
endfunction
