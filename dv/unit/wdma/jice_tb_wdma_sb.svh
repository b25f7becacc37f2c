// Scoreboard of the write DMA test. Jobs are added in job order; each completion event must be
// the next job's, after the completion record's write response, with qid, idx, irq, status
// (jice_tb_wjob::exp_status over the write errors the slave returned) and cpl_err (the record's
// own write got an error). Then memory is checked against the job model: every output byte
// written, with its value unless its burst got an error response; the tag written exactly when
// expected; the record's 16 bytes; `guard` bytes below and above every buffer never written.
// Finally the job's addresses are dropped, so a later write to them counts as a stray write.
class jice_tb_wdma_sb;

  jice_tb_axi_wr_slave slv;
  jice_tb_byte_mem     mem;
  jice_tb_wjob         pending     [$];
  int unsigned         guard                                                      = 32;

  // statistics
  int unsigned         n_evt                                                      = 0;
  int unsigned         n_wr_err                                                   = 0;
  int unsigned         n_cpl_err                                                  = 0;
  int unsigned         n_tags                                                     = 0;
  int unsigned         n_status    [8];
  int unsigned         n_res_wr_err[8];  // write errors in jobs by result status

  function new(jice_tb_axi_wr_slave slv_i, jice_tb_byte_mem mem_i);
    slv = slv_i;
    mem = mem_i;
    foreach (n_status[i]) n_status[i] = 0;
    foreach (n_res_wr_err[i]) n_res_wr_err[i] = 0;
  endfunction

  function void add(jice_tb_wjob j);
    pending.push_back(j);
    j.enroll(slv);
  endfunction

  function void check_byte(jice_tb_wjob j, string what, longint unsigned a, bit [7:0] v);
    if (!slv.wstate.exists(a)) begin
      jice_tb_report::fail($sformatf("%s: %s byte 0x%0h never written", j.describe(), what, a));
    end else if (slv.wstate[a] == 2'd1 && mem.read(a) != v) begin
      jice_tb_report::fail(
        $sformatf(
        "%s: %s byte 0x%0h is 0x%02h, expected 0x%02h", j.describe(), what, a, mem.read(a), v));
    end
  endfunction

  function void check_untouched(jice_tb_wjob j, string what, longint unsigned a);
    if (slv.region.exists(a)) return;  // a neighbouring buffer of the same job
    if (slv.wstate.exists(a) || mem.touched(a)) begin
      jice_tb_report::fail($sformatf("%s: %s byte 0x%0h was written", j.describe(), what, a));
    end
  endfunction

  function void check_memory(jice_tb_wjob j, bit [127:0] rec, bit cpl_err);
    longint unsigned a[$];
    int unsigned     n[$];
    int unsigned     k;
    bit              tag_wr;
    k = 0;
    foreach (j.segs[s]) begin
      for (int unsigned i = 0; i < 32'(j.segs[s].len); i++) begin
        check_byte(j, "output", longint'(j.segs[s].addr) + i, j.out[k]);
        k++;
      end
    end
    // A tag may be withheld after a data write error: written wholly or not at all
    tag_wr = j.tag_exp && j.wj.tag_len != 0 && slv.wstate.exists(longint'(j.wj.tag_ptr));
    for (int unsigned i = 0; i < 32'(j.wj.tag_len); i++) begin
      if (tag_wr) check_byte(j, "tag", longint'(j.wj.tag_ptr) + i, j.jr.tag[8*i+:8]);
      else check_untouched(j, "unwritten tag", longint'(j.wj.tag_ptr) + i);
    end
    for (int unsigned i = 0; i < CplBytes; i++) begin
      if (!cpl_err) check_byte(j, "completion", longint'(j.wj.cpl_addr) + i, rec[8*i+:8]);
    end
    j.buffers(a, n);
    foreach (a[b]) begin
      for (int unsigned g = 1; g <= guard; g++) begin
        check_untouched(j, "guard", a[b] - g);
        check_untouched(j, "guard", a[b] + n[b] - 1 + g);
      end
    end
  endfunction

  // Drops every address of the job (buffers and guards) and its per-job slave state; abandoned:
  // the design was reset alone, so responses of the job may still arrive
  function void retire(jice_tb_wjob j, bit abandoned = 1'b0);
    longint unsigned a[$];
    int unsigned     n[$];
    j.buffers(a, n);
    foreach (a[b]) begin
      for (longint unsigned x = a[b] - guard; x < a[b] + n[b] + guard; x++) slv.forget_addr(x);
    end
    slv.forget_owner(j.seq, abandoned);
  endfunction

  function void on_evt(jice_cpl_evt_t e);
    jice_tb_wjob  j;
    status_e st;
    detail_e    det;
    bit           wr_err;
    bit           cpl_err;
    if (pending.size() == 0) begin
      jice_tb_report::fail($sformatf(
                           "completion event (q %0d idx %0d) with no job pending", e.qid, e.idx));
      return;
    end
    j = pending.pop_front();
    n_evt++;
    wr_err = slv.wr_err[j.seq];
    cpl_err = slv.cpl_err[j.seq];
    if (slv.cpl_acked[j.seq] != CplBytes || slv.cpl_b_cyc[j.seq] >= jice_tb_report::cycle) begin
      jice_tb_report::fail(
        $sformatf("%s: completion event before the record's write response", j.describe()));
    end
    j.exp_status(wr_err, st, det);
    if (e.qid != j.wj.qid || e.idx != j.wj.idx || e.irq != j.wj.irq || status_e'(e.status) != st ||
        e.cpl_err != cpl_err) begin
      jice_tb_report::fail($sformatf(
                           {
                             "%s: completion event q %0d idx %0d irq %0d status %s ",
                             "cpl_err %0d, expected q %0d idx %0d irq %0d status %s ",
                             "(record detail %0d) cpl_err %0d"
                           },
                           j.describe(),
                           e.qid,
                           e.idx,
                           e.irq,
                           e.status.name(),
                           e.cpl_err,
                           j.wj.qid,
                           j.wj.idx,
                           j.wj.irq,
                           st.name(),
                           det,
                           cpl_err
                           ));
    end
    check_memory(j, j.record(wr_err), cpl_err);
    if (wr_err) n_wr_err++;
    if (wr_err) n_res_wr_err[j.jr.status[2:0]]++;
    if (cpl_err) n_cpl_err++;
    if (j.tag_exp && slv.wstate.exists(longint'(j.wj.tag_ptr))) n_tags++;
    n_status[st[2:0]]++;
    retire(j);
  endfunction

  function string stats();
    string s;
    s = "completions by status:";
    foreach (n_status[i]) s = {s, $sformatf(" %0d", n_status[i])};
    s = {s, "; write errors by result status:"};
    foreach (n_res_wr_err[i]) s = {s, $sformatf(" %0d", n_res_wr_err[i])};
    return s;
  endfunction

  // Reset: jobs in flight are abandoned
  function void drop_all(bit abandoned = 1'b0);
    foreach (pending[i]) retire(pending[i], abandoned);
    pending.delete();
  endfunction

endclass : jice_tb_wdma_sb
