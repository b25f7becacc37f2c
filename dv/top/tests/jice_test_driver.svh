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
// coalescing took fewer interrupts than completions; no driver error.
// ---------------------------------------------------------------------------------------------
// DPI-C interface of the driver program (dv/top/jice_drv_dpi.cpp)
// ---------------------------------------------------------------------------------------------
typedef enum int {
  DRV_DONE      = 0,
  DRV_APB_READ  = 1,
  DRV_APB_WRITE = 2,
  DRV_WAIT_IRQ  = 3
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
  int unsigned completed;
  int unsigned drv_irqs;
  int unsigned drv_completions;
  int unsigned drv_waits;
  bit done;

  function new(jice_env env);
    super.new("top_driver", env);
    max_cycles = 3_000_000;
    num_jobs   = 48;
    ring_log2  = 3;
    next       = 0;
    completed  = 0;
    done       = 1'b0;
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
    env.reset();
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
    drv_test = this;
    run_program();
    if (!done) jice_env_report::error("the driver program did not finish");
    if (completed != num_jobs || env.sb.outstanding() != 0) begin
      jice_env_report::error(
        $sformatf(
        "%0d of %0d jobs completed, %0d outstanding", completed, num_jobs, env.sb.outstanding()));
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
          env.apb.write(12'(addr), data);
          rsp = 0;
        end
        DRV_WAIT_IRQ: begin
          int unsigned n;
          for (n = 0; n < data && !env.apb_vif.cb.irq; n++) @(env.apb_vif.cb);
          rsp = env.apb_vif.cb.irq;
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
    log2   = ring_log2;
    weight = 1 + q % 4;
    db     = env.ring_alloc.alloc(DescBytes << ring_log2, 4096, 64 * $urandom_range(63));
    cb     = env.ring_alloc.alloc(CplBytes << ring_log2, 16, 16 * $urandom_range(15));
    void'(env.mem.add_wr_region(cb, CplBytes << ring_log2, "completion ring"));
    dbase[q] = db;
    cbase[q] = cb;
  endfunction

  function jice_job job_to_post(output int unsigned id);
    if (next >= jobs.size()) return null;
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
    slot        = longint'(idx) & ((64'd1 << ring_log2) - 1);
    j.idx       = idx;
    j.desc_addr = dbase[j.q] + slot * DescBytes;
    j.cpl_addr  = cbase[j.q] + slot * CplBytes;
    got         = env.mem.read_bytes(j.desc_addr, DescBytes);
    exp         = j.desc.to_bytes();
    if (got != exp) begin
      jice_env_report::error(
        $sformatf("job %0d: the driver's descriptor differs from %s", id, j.desc.sprint()));
    end
    // the driver filled the slot when it set the ring up; its phase must be the opposite one
    j.cpl_phase = jice_ref_spec::cpl_phase(16'(idx), ring_log2);
    if (!jice_scoreboard::is_stale_phase(
        env.mem.read_bytes(j.cpl_addr, CplBytes), j.cpl_phase
      )) begin
      jice_env_report::error($sformatf(
                             "job %0d: completion slot %0d not prepared by the driver", id, slot));
    end
    env.mem.write_bytes(j.cpl_addr, jice_scoreboard::stale_record(j.cpl_phase));
    j.post_cycle = env.sb.slv.now;
    env.sb.add(j);
  endfunction

  function void completion(int unsigned q, int unsigned idx, longint unsigned w0,
                           longint unsigned w1);
    jice_ref_bytes_t rec;
    for (int unsigned i = 0; i < 8; i++) rec.push_back(w0[8*i+:8]);
    for (int unsigned i = 0; i < 8; i++) rec.push_back(w1[8*i+:8]);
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

function automatic void tb_drv_done(input int unsigned irqs, input int unsigned completions,
                                    input int unsigned waits);
  drv_test.drv_irqs        = irqs;
  drv_test.drv_completions = completions;
  drv_test.drv_waits       = waits;
  drv_test.done            = 1'b1;
endfunction
