// top_secure: secure-only registers (PPROT) and the AXI4 protection type of each queue (Q_PROT),
// from the register map (jice_regmap_pkg) and the register document's access rules.
//   PPROT: every register the map marks secure-only refuses a non-secure read (PSLVERR, data
//   zero) and a non-secure write (PSLVERR, the value kept, read back by a secure access); the
//   other global registers answer non-secure reads; the registers of a non-secure queue answer
//   non-secure accesses, those of a secure queue (Q_PROT.AXPROT[1] = 0) refuse them, at the first
//   and the last queue, through both checks: accesses that complete in the APB domain (ring base
//   reads) and accesses that cross to the core domain (Q_CPL reads, Q_PROD and Q_COAL writes).
//   AxPROT: each queue gets its own Q_PROT (all eight values at zonal-gateway); after jobs of every
//   kind on every queue (compact and gather, 96-bit and longer IVs, encryption with a tag write,
//   decryption with a tag read, GMAC), every AR and AW of the bus that falls in a queue's
//   descriptor ring, completion ring or job buffers carries that queue's Q_PROT, and each queue
//   had descriptor reads, buffer reads, buffer writes and completion writes checked.
class jice_test_secure extends jice_test_base;

  localparam bit [2:0] ProtSecure = 3'b000;
  localparam bit [2:0] ProtNonSecure = 3'b010;

  jice_regmap_pkg::rm_reg_t         regs  [            $];
  jice_regmap_pkg::rm_field_t       fields[            $];
  jice_job                          jobs  [            $];
  bit                         [2:0] qprot [SpecNumQueues];

  function new(jice_env env);
    super.new("top_secure", env);
    max_cycles = 3_000_000;
  endfunction

  function bit [11:0] addr_of(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    if (!r.in_queue) return r.offset;
    return jice_regmap_pkg::QueueBase + 12'(jice_regmap_pkg::QueueStride * q) + r.offset;
  endfunction

  function string name_of(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    return r.in_queue ? $sformatf("%s[%0d]", r.name, q) : r.name;
  endfunction

  // Bits of the register's read-write fields
  function bit [31:0] rw_mask(jice_regmap_pkg::rm_reg_t r);
    bit [31:0] m;
    m = '0;
    for (int unsigned i = r.first_field; i < r.first_field + r.num_fields; i++) begin
      if (fields[i].access == jice_regmap_pkg::RM_RW) begin
        m |= 32'(((64'd1 << fields[i].width) - 1) << fields[i].lsb);
      end
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Accesses with a given protection type
  // ---------------------------------------------------------------------------------------------
  task ns_read(bit [11:0] addr, output bit [31:0] data, input bit exp_err);
    env.apb.prot = ProtNonSecure;
    env.apb.read(addr, data, exp_err);
    env.apb.prot = ProtSecure;
  endtask

  task ns_write(bit [11:0] addr, bit [31:0] data, bit exp_err);
    env.apb.prot = ProtNonSecure;
    env.apb.write(addr, data, exp_err);
    env.apb.prot = ProtSecure;
  endtask

  // A non-secure read and write of a register that must refuse them: PSLVERR, data zero, the
  // value kept (RW fields written with their complement)
  task refused(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    bit [11:0] a;
    bit [31:0] prev_val;
    bit [31:0] got;
    bit [31:0] m;
    a = addr_of(r, q);
    m = rw_mask(r);
    env.apb.read(a, prev_val);
    ns_read(a, got, 1'b1);
    if (got != '0) begin
      jice_env_report::error($sformatf("non-secure read of %s returned 0x%08h", name_of(r, q), got
                             ));
    end
    if (m != '0) begin
      ns_write(a, (prev_val ^ m) & m, 1'b1);
      env.apb.read_check(a, prev_val, m, $sformatf(
                         "%s after a refused non-secure write", name_of(r, q)));
    end
  endtask

  // Non-secure reads answered (no PSLVERR) and, for the given register, a non-secure write
  task answered(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    bit [31:0] got;
    ns_read(addr_of(r, q), got, 1'b0);
  endtask

  task check_pprot();
    int unsigned n_refused;
    int unsigned n_answered;
    int unsigned qsel[$];
    bit [31:0]   v;
    n_refused  = 0;
    n_answered = 0;
    // Global registers
    foreach (regs[i]) begin
      if (regs[i].in_queue) continue;
      if (regs[i].secure) begin
        refused(regs[i], 0);
        n_refused++;
      end else begin
        answered(regs[i], 0);
        n_answered++;
      end
    end
    // IRQ_ENABLE stays open: a non-secure write takes effect
    ns_write(jice_regmap_pkg::RegIrqEnable, 32'h0000_0300, 1'b0);
    env.apb.read_check(jice_regmap_pkg::RegIrqEnable, 32'h0000_0300, '1, "IRQ_ENABLE");
    env.sw.set_irq_enable(32'h0);
    // Queue registers of the first and the last queue, non-secure then secure queue
    qsel.push_back(0);
    if (SpecNumQueues > 1) qsel.push_back(SpecNumQueues - 1);
    foreach (qsel[k]) begin
      int unsigned q;
      int unsigned other;
      q     = qsel[k];
      other = (q == 0) ? SpecNumQueues - 1 : 0;
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQCtrl), 32'h0);
      foreach (regs[i]) begin
        if (!regs[i].in_queue) continue;
        if (regs[i].secure) begin
          refused(regs[i], q);
          n_refused++;
        end else begin
          answered(regs[i], q);
          n_answered++;
        end
      end
      // Non-secure writes of an open queue take effect (core domain: Q_COAL)
      ns_write(env.sw.qreg(q, jice_regmap_pkg::RegQCoal), 32'h0000_0105, 1'b0);
      env.apb.read_check(env.sw.qreg(q, jice_regmap_pkg::RegQCoal), 32'h0000_0105, '1,
                         "Q_COAL by a non-secure write");
      // The queue made secure: every register refuses non-secure accesses
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQProt), 32'(ProtSecure));
      foreach (regs[i]) begin
        if (!regs[i].in_queue) continue;
        refused(regs[i], q);
        n_refused++;
      end
      ns_write(env.sw.qreg(q, jice_regmap_pkg::RegQProd), 32'h1, 1'b1);
      env.apb.read_check(env.sw.qreg(q, jice_regmap_pkg::RegQProd), 32'(env.sw.qs[q].prod),
                         32'hffff, "Q_PROD after a refused non-secure doorbell");
      // ... secure accesses still work, and the other queue stays open
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQCoal), 32'h0);
      env.apb.read_check(env.sw.qreg(q, jice_regmap_pkg::RegQCoal), 32'h0, '1,
                         "Q_COAL of a secure queue");
      if (other != q) begin
        ns_read(env.sw.qreg(other, jice_regmap_pkg::RegQCpl), v, 1'b0);
        ns_read(env.sw.qreg(other, jice_regmap_pkg::RegQDbaseLo), v, 1'b0);
      end
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQProt), 32'(ProtNonSecure));
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQCtrl), 32'h1 | (32'(1 + q % 4) << 8));
    end
    $display("INFO %s: %0d non-secure accesses refused, %0d answered", name, n_refused, n_answered);
    if (n_refused == 0 || n_answered == 0) begin
      jice_env_report::error("PPROT: no register refused or none answered");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // AxPROT per queue
  // ---------------------------------------------------------------------------------------------
  typedef enum int unsigned {
    KindDesc = 0,   // descriptor ring read
    KindCpl  = 1,   // completion ring write
    KindRead = 2,   // job buffer read (IV, lists, AAD, text, expected tag)
    KindWrite = 3   // job buffer write (output, tag)
  } kind_e;

  int unsigned seen[SpecNumQueues][4];

  function automatic bit in_range(longint unsigned a, longint unsigned lo, longint unsigned n);
    longint unsigned lo_beat;
    lo_beat = lo & ~(64'(SpecDataWidth / 8) - 64'd1);
    return (n != 0) && (a >= lo_beat) && (a < lo + n);
  endfunction

  // Every queue that owns the address (ring or job buffer) with the transaction's kind: returns
  // whether one of them has the transaction's AxPROT
  function automatic bit owner_prot_ok(bit write, longint unsigned a, bit [2:0] prot,
                                       output bit owned);
    bit ok;
    ok    = 1'b0;
    owned = 1'b0;
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      if (!write && in_range(
          a, env.sw.qs[q].dbase, 64'(jice_ref_spec::DescBytes) << env.sw.qs[q].ring_log2
        )) begin
        owned = 1'b1;
        if (prot == qprot[q]) begin
          ok = 1'b1;
          seen[q][KindDesc]++;
        end
      end
      if (write && in_range(
          a, env.sw.qs[q].cbase, 64'(jice_ref_spec::CplBytes) << env.sw.qs[q].ring_log2
        )) begin
        owned = 1'b1;
        if (prot == qprot[q]) begin
          ok = 1'b1;
          seen[q][KindCpl]++;
        end
      end
    end
    foreach (jobs[i]) begin
      bit hit;
      hit = in_range(a, jobs[i].tag_addr, 64'(jobs[i].tag_len)) ||
        in_range(a, jobs[i].iv_addr, (jobs[i].iv_addr == 0) ? 0 : 64'(jobs[i].iv.size()));
      foreach (jobs[i].bufs[b]) hit |= in_range(a, jobs[i].bufs[b].addr, 64'(jobs[i].bufs[b].len));
      if (hit) begin
        owned = 1'b1;
        if (prot == qprot[jobs[i].q]) begin
          ok = 1'b1;
          seen[jobs[i].q][write?KindWrite : KindRead]++;
        end
      end
    end
    return ok;
  endfunction

  task check_axprot();
    int unsigned n_bad;
    int unsigned n_unowned;
    // Q_PROT of each queue: all eight values at eight queues, secure and all ones at two
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      qprot[q] = (SpecNumQueues == 2) ? ((q == 0) ? 3'b000 : 3'b111) : 3'((q * 3 + 1) % 8);
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQCtrl), 32'h0);
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQProt), 32'(qprot[q]));
      env.apb.read_check(env.sw.qreg(q, jice_regmap_pkg::RegQProt), 32'(qprot[q]), 32'h7, "Q_PROT");
      env.apb.write(env.sw.qreg(q, jice_regmap_pkg::RegQCtrl), 32'h1 | (32'(1 + q % 4) << 8));
    end
    env.slv.prot_log.delete();
    env.slv.log_prot = 1'b1;
    // Jobs of every kind on every queue
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      jice_job j;
      j = new_job(q, 8'(q % 4), 1'b0, 12, 16, 100, 16, 1'b0, 1'b1);
      j.expect_status(ST_OK);
      jobs.push_back(j);
      j = new_job(q, 8'(q % 4), 1'b0, 40, 30, 64, 12);
      j.expect_status(ST_OK);
      jobs.push_back(j);
      j = new_job(q, 8'(q % 4), 1'b0, 12, 20, 200, 16, 1'b0, 1'b1);
      make_decrypt(j);
      j.expect_status(ST_OK);
      jobs.push_back(j);
      j = new_job(q, 8'(q % 4), 1'b0, 12, 48, 0, 8, 1'b1);
      j.expect_status(ST_OK);
      jobs.push_back(j);
    end
    foreach (jobs[i]) begin
      jobs[i].build(env.mem, env.alloc);
      env.sw.submit(jobs[i]);
    end
    env.sw.wait_all();
    env.slv.log_prot = 1'b0;
    n_bad     = 0;
    n_unowned = 0;
    foreach (env.slv.prot_log[i]) begin
      bit owned;
      if (!owner_prot_ok(
          env.slv.prot_log[i].write, env.slv.prot_log[i].addr, env.slv.prot_log[i].prot, owned
        )) begin
        if (owned) n_bad++;
        else n_unowned++;
        if (n_bad + n_unowned <= 10) begin
          jice_env_report::error($sformatf(
                                 "%s at 0x%0h with AxPROT %03b: %s",
                                 env.slv.prot_log[i].write ? "AW" : "AR",
                                 env.slv.prot_log[i].addr,
                                 env.slv.prot_log[i].prot,
                                 owned ? "not the Q_PROT of its queue" : "in no ring or buffer"
                                 ));
        end
      end
    end
    $display("INFO %s: %0d AR and AW checked against Q_PROT, %0d wrong, %0d outside every buffer",
             name, env.slv.prot_log.size(), n_bad, n_unowned);
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      $display("INFO %s: queue %0d Q_PROT %03b: %0d descriptor reads, %0d buffer reads, %0d %s",
               name, q, qprot[q], seen[q][KindDesc], seen[q][KindRead], seen[q][KindWrite],
               $sformatf("buffer writes, %0d completion writes", seen[q][KindCpl]));
      foreach (seen[q][k]) begin
        if (seen[q][k] == 0) begin
          jice_env_report::error($sformatf(
                                 "queue %0d: no transaction of kind %0d with its Q_PROT", q, k));
        end
      end
    end
  endtask

  virtual task body();
    regs.delete();
    fields.delete();
    jice_regmap_pkg::jice_regmap(regs, fields);
    bring_up(SpecNumQueues, 4);
    install_keys(4);
    check_pprot();
    check_axprot();
  endtask

endclass : jice_test_secure
