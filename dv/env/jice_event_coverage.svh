// Cover points of the test plan's corner cases, sampled from design events through the probe
// jice_cov_probe_if (never from the stimulus), one sample per event:
// - cg_core_lengths: per look-aside GCM job as the crypto core takes its items (job_last), its
//   AAD and text block counts modulo q crossed where both end in a partial block, and how each
//   ends (none, full block, partial block);
// - cg_core_kinds: what the core sees of a job: empty (J0 and length block only), GMAC only (AAD,
//   no text), AAD and text, text only, no crypto work (status only), AES-CMAC;
// - cg_ctr_wrap: a text block whose counter low word is 2^32 - 1, and one whose counter wrapped
//   to 0 (inc32);
// - cg_hpow_busy: while the context store's H-power unit computes an install's powers, jobs of
//   that context in flight in the formatter, a formatter read of that context, another
//   key-load request waiting at the port;
// - cg_iv_slots: a lent IV-hash slot taken by the GHASH multiplier while a look-aside data block
//   is ready to issue, or waits at the GHASH input;
// - cg_err_next: the first block of a look-aside hash taken by GHASH while the hash of the job
//   before is still in flight, that job's read error having first marked its last text block,
//   its last AAD block (no text) or its expected tag (the job's last read).
// q is SpecGhashLanes of jice_tb_cfg_pkg. Status codes are the specification's.
class jice_event_coverage;

  localparam int unsigned Q = SpecGhashLanes;
  // How a job's AAD or text ends
  localparam int unsigned EndNone = 0;
  localparam int unsigned EndFull = 1;
  localparam int unsigned EndPartial = 2;
  // Where a job's read error first shows (item kind), for cg_err_next
  localparam int unsigned ErrNone = 0;
  localparam int unsigned ErrLastText = 1;
  localparam int unsigned ErrLastAad = 2;
  localparam int unsigned ErrTag = 3;
  localparam int unsigned ErrOther = 4;

  virtual jice_cov_probe_if vif;

  // Sampled values
  int unsigned aad_res;
  int unsigned text_res;
  int unsigned aad_res_pp;  // aad_res when AAD and text both end partial, else Q (no bin)
  int unsigned text_res_pp;
  int unsigned aad_end;
  int unsigned text_end;
  int unsigned core_kind;  // 0 empty, 1 GMAC only, 2 AAD and text, 3 text only, 4 none, 5 CMAC
  int unsigned ctr_event;  // 0 counter low word 2^32 - 1, 1 wrapped to 0
  int unsigned hpow_event;  // 0 jobs of the context, 1 read of the context, 2 request waiting
  int unsigned iv_event;  // 0 ahead of a block ready to issue, 1 while a block waits
  int unsigned err_event;  // ErrLastText, ErrLastAad, ErrTag

  // Counts, for the report
  int unsigned n_jobs;
  int unsigned n_ctr_top;
  int unsigned n_ctr_wrap;
  int unsigned n_err_next;
  int unsigned n_kind[6];  // per core_kind
  int unsigned n_err[4];  // per err_event
  int unsigned n_hpow[3];  // per hpow_event
  int unsigned n_iv[2];  // per iv_event

  covergroup cg_core_lengths;
    cp_aad_res: coverpoint aad_res {bins r[] = {[0 : Q - 1]};}
    cp_text_res: coverpoint text_res {bins r[] = {[0 : Q - 1]};}
    cp_aad_res_pp: coverpoint aad_res_pp {bins r[] = {[0 : Q - 1]};}
    cp_text_res_pp: coverpoint text_res_pp {bins r[] = {[0 : Q - 1]};}
    cp_aad_end: coverpoint aad_end {
      bins none = {EndNone}; bins full = {EndFull}; bins partial = {EndPartial};
    }
    cp_text_end: coverpoint text_end {
      bins none = {EndNone}; bins full = {EndFull}; bins partial = {EndPartial};
    }
    x_res_both_partial: cross cp_aad_res_pp, cp_text_res_pp;
    x_ends: cross cp_aad_end, cp_text_end;
  endgroup

  covergroup cg_core_kinds;
    cp_core_kind: coverpoint core_kind {
      bins empty = {0};
      bins gmac_only = {1};
      bins aad_and_text = {2};
      bins text_only = {3};
      bins no_crypto = {4};
      bins cmac = {5};
    }
  endgroup

  covergroup cg_ctr_wrap;
    cp_ctr: coverpoint ctr_event {bins low_word_max = {0}; bins low_word_wrapped = {1};}
  endgroup

  covergroup cg_hpow_busy;
    cp_hpow_busy: coverpoint hpow_event {
      bins ctx_jobs_in_flight = {0}; bins ctx_read = {1}; bins request_waiting = {2};
    }
  endgroup

  covergroup cg_iv_slots;
    cp_iv_slot: coverpoint iv_event {bins ahead_of_ready_block = {0}; bins block_waiting = {1};}
  endgroup

  covergroup cg_err_next;
    cp_err_next: coverpoint err_event {
      bins last_text = {ErrLastText}; bins last_aad = {ErrLastAad}; bins expected_tag = {ErrTag};
    }
  endgroup

  function new(virtual jice_cov_probe_if vif);
    this.vif        = vif;
    cg_core_lengths = new();
    cg_core_kinds   = new();
    cg_ctr_wrap     = new();
    cg_hpow_busy    = new();
    cg_iv_slots     = new();
    cg_err_next     = new();
    n_jobs          = 0;
    n_ctr_top       = 0;
    n_ctr_wrap      = 0;
    n_err_next      = 0;
    foreach (n_kind[i]) n_kind[i] = 0;
    foreach (n_err[i]) n_err[i] = 0;
    foreach (n_hpow[i]) n_hpow[i] = 0;
    foreach (n_iv[i]) n_iv[i] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Monitor: one pass per core clock cycle
  // ---------------------------------------------------------------------------------------------
  task run();
    // the job whose items the core is taking
    int unsigned     aad_blks;
    int unsigned     text_blks;
    int unsigned     aad_last_n;  // bytes of the latest AAD block
    int unsigned     text_last_n;
    bit              has_j0;
    bit              has_hash;
    bit              has_cmac;
    int unsigned     err_kind;  // kind of the first item with ST_RD_ERR (ErrNone: none yet)
    int unsigned     err_aad_no;  // AAD or text blocks up to and including that item
    int unsigned     err_text_no;
    int unsigned     err_class;
    // look-aside hashes: index at the core's input, started and finished in GHASH
    longint unsigned hash_idx;
    longint unsigned gh_started;
    longint unsigned gh_out;
    int unsigned     hash_err[longint unsigned];
    // H-power computation of one install
    bit              hp_busy;
    bit              hp_seen[3];
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        aad_blks = 0;
        text_blks = 0;
        has_j0 = 0;
        has_hash = 0;
        has_cmac = 0;
        err_kind = ErrNone;
        hash_idx = 0;
        gh_started = 0;
        gh_out = 0;
        hash_err.delete();
        hp_busy = 0;
        continue;
      end
      // GHASH: the hash before this first block still in flight (hashes leave in order)
      if (vif.cb.gh_la_first_take) begin
        if (gh_started != 0 && gh_out < gh_started && hash_err.exists(gh_started - 1)) begin
          err_event = hash_err[gh_started-1];
          if (err_event != ErrNone && err_event != ErrOther) begin
            n_err_next++;
            n_err[err_event]++;
            cg_err_next.sample();
          end
        end
        if (gh_started != 0) hash_err.delete(gh_started - 1);
        gh_started++;
      end
      if (vif.cb.gh_la_hash_out) gh_out++;
      if (vif.cb.gh_iv_take && vif.cb.gh_la_issue_wait) begin
        iv_event = 0;
        n_iv[0]++;
        cg_iv_slots.sample();
      end
      if (vif.cb.gh_iv_take && vif.cb.gh_la_blk_wait) begin
        iv_event = 1;
        n_iv[1]++;
        cg_iv_slots.sample();
      end
      // H-power unit: events while it computes one install's powers, each sampled once
      if (vif.cb.hpow_start) begin
        hp_busy = 1'b1;
        foreach (hp_seen[e]) hp_seen[e] = 1'b0;
      end
      if (hp_busy) begin
        if (vif.cb.op_ctx_jobs && !hp_seen[0]) begin
          hp_seen[0] = 1'b1;
          hpow_event = 0;
          n_hpow[0]++;
          cg_hpow_busy.sample();
        end
        if (vif.cb.ctx_req_valid && vif.cb.ctx_req_ctx == vif.cb.op_ctx && !hp_seen[1]) begin
          hp_seen[1] = 1'b1;
          hpow_event = 1;
          n_hpow[1]++;
          cg_hpow_busy.sample();
        end
        if (vif.cb.kl_req_wait && !hp_seen[2]) begin
          hp_seen[2] = 1'b1;
          hpow_event = 2;
          n_hpow[2]++;
          cg_hpow_busy.sample();
        end
      end
      if (vif.cb.hpow_done) hp_busy = 1'b0;
      // Items at the core's input
      if (vif.cb.item_take) begin
        if (vif.cb.item_j0) has_j0 = 1'b1;
        if (vif.cb.item_cmac) has_cmac = 1'b1;
        if (vif.cb.item_aad) begin
          aad_blks++;
          aad_last_n = vif.cb.item_nbytes;
        end
        if (vif.cb.item_text) begin
          text_blks++;
          text_last_n = vif.cb.item_nbytes;
          // (items with an error status carry a zero key and powers: their counters are left out)
          if (vif.cb.item_status == ST_OK && vif.cb.item_ctr_low == 32'hffff_ffff) begin
            n_ctr_top++;
            ctr_event = 0;
            cg_ctr_wrap.sample();
          end
          if (vif.cb.item_status == ST_OK && vif.cb.item_ctr_low == 32'h0) begin
            n_ctr_wrap++;
            ctr_event = 1;
            cg_ctr_wrap.sample();
          end
        end
        if (vif.cb.item_hash_first && (vif.cb.item_aad || vif.cb.item_text || vif.cb.item_len))
        begin
          has_hash = 1'b1;
        end
        if (vif.cb.item_status == ST_RD_ERR && err_kind == ErrNone) begin
          err_kind    = vif.cb.item_text ? ErrLastText :
                        vif.cb.item_aad ? ErrLastAad : vif.cb.item_tag ? ErrTag : ErrOther;
          err_aad_no  = aad_blks;
          err_text_no = text_blks;
        end
        if (vif.cb.item_job_last) begin
          // the error first marked the job's last read: its last text block, its last AAD
          // block when it has no text, or its expected tag
          err_class = ErrOther;
          case (err_kind)
            ErrNone: err_class = ErrNone;
            ErrLastText: if (err_text_no == text_blks) err_class = ErrLastText;
            ErrLastAad: if (err_aad_no == aad_blks && text_blks == 0) err_class = ErrLastAad;
            ErrTag: err_class = ErrTag;
            default: ;
          endcase
          if (has_hash) hash_err[hash_idx++] = err_class;
          sample_job(aad_blks, text_blks, aad_last_n, text_last_n, has_j0, has_cmac);
          aad_blks  = 0;
          text_blks = 0;
          has_j0    = 1'b0;
          has_hash  = 1'b0;
          has_cmac  = 1'b0;
          err_kind  = ErrNone;
        end
      end
    end
  endtask

  function void sample_job(int unsigned na, int unsigned nt, int unsigned la, int unsigned lt,
                           bit j0, bit cmac);
    n_jobs++;
    if (cmac) core_kind = 5;
    else if (!j0) core_kind = 4;
    else if (na == 0 && nt == 0) core_kind = 0;
    else if (nt == 0) core_kind = 1;
    else if (na != 0) core_kind = 2;
    else core_kind = 3;
    n_kind[core_kind]++;
    cg_core_kinds.sample();
    if (cmac || !j0) return;
    aad_res     = na % Q;
    text_res    = nt % Q;
    aad_end     = (na == 0) ? EndNone : ((la == 16) ? EndFull : EndPartial);
    text_end    = (nt == 0) ? EndNone : ((lt == 16) ? EndFull : EndPartial);
    aad_res_pp  = (aad_end == EndPartial && text_end == EndPartial) ? aad_res : Q;
    text_res_pp = (aad_end == EndPartial && text_end == EndPartial) ? text_res : Q;
    cg_core_lengths.sample();
  endfunction

  function void report();
    jice_env_report::info($sformatf(
                          {
                            "design-event coverage: core lengths %0.1f%%, kinds %0.1f%%, ",
                            "counter %0.1f%% (%0d at 2^32 - 1, %0d wrapped), H-power %0.1f%%, ",
                            "IV slots %0.1f%%, error then next hash %0.1f%% (%0d); %0d jobs"
                          },
                          cg_core_lengths.get_inst_coverage(),
                          cg_core_kinds.get_inst_coverage(),
                          cg_ctr_wrap.get_inst_coverage(),
                          n_ctr_top,
                          n_ctr_wrap,
                          cg_hpow_busy.get_inst_coverage(),
                          cg_iv_slots.get_inst_coverage(),
                          cg_err_next.get_inst_coverage(),
                          n_err_next,
                          n_jobs
                          ));
    jice_env_report::info($sformatf(
                          {
                            "design events: jobs empty %0d, GMAC only %0d, AAD and text %0d, ",
                            "text only %0d, no crypto %0d, CMAC %0d; installs' H powers with ",
                            "jobs of the context %0d, a read of it %0d, a request waiting %0d; ",
                            "IV-hash slots ahead of a ready block %0d, of a waiting block %0d; ",
                            "read error on the last text %0d, last AAD %0d, tag %0d, then the ",
                            "next hash"
                          },
                          n_kind[0],
                          n_kind[1],
                          n_kind[2],
                          n_kind[3],
                          n_kind[4],
                          n_kind[5],
                          n_hpow[0],
                          n_hpow[1],
                          n_hpow[2],
                          n_iv[0],
                          n_iv[1],
                          n_err[ErrLastText],
                          n_err[ErrLastAad],
                          n_err[ErrTag]
                          ));
  endfunction

endclass : jice_event_coverage
