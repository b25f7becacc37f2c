// AXI4 write slave of the testbench over jice_tb_byte_mem. The test registers every byte that
// may be written (region: owner job, kind data/tag/completion, expected value) and, per owner,
// its data bytes and the bytes of a tag that may be written.
// AW and W are accepted independently (pct_aw_ready, pct_w_ready; W may lead AW); the k-th W
// burst (delimited by WLAST) pairs with the k-th AW. A paired burst is checked
// and applied: WLAST exactly on beat AWLEN, strobes non-zero on every beat, none below AWADDR on
// the first beat, every strobed byte inside a registered region, one owner and kind per burst,
// no byte written twice, data and tag bytes equal to their expected values, and every data byte
// delivered to the design (data_avail, set by the test) in a cycle before its burst's AW became
// valid (write DMA specification: an AW waits until all its beats are buffered). Its response
// is SLVERR or DECERR with probability err_pm[kind] per mille, or always for the data bursts of
// an owner in force_data_err, or for the burst with the last data byte of an owner in
// force_last_data_err (memory then keeps its old bytes), else OKAY; it leaves
// b_lat_min..b_lat_max cycles later, in AW order per ID (reorder_b lets different IDs overtake
// each other), held until b_ready.
// Ordering check: when a completion burst of owner J is paired, every data byte and every
// written tag byte of J must have been acknowledged by a B transferred in a cycle before the
// completion's AW handshake, completion owners never decrease (completions in job order), and
// the tag rule holds: the whole tag is written when no data write of J failed, none when one
// did; a tag burst's AW comes after the B transfers of all of J's data bursts.
// Responses for owners abandoned at a reset of the design alone (dropped) are counted only.
class jice_tb_axi_wr_slave;

  localparam int unsigned KindData = 0;
  localparam int unsigned KindTag = 1;
  localparam int unsigned KindCpl = 2;
  localparam int unsigned NumKinds = 3;

  typedef struct {
    int          owner;
    int unsigned kind;
    bit [7:0]    val;
  } region_t;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    longint unsigned cyc;   // AW handshake
    longint unsigned rise;  // first cycle with the AW valid
  } aw_t;

  typedef struct {
    bit [DataWidth-1:0] data;
    bit [StrbWidth-1:0] strb;
    bit                 last;
  } w_t;

  typedef struct {
    int unsigned     id;
    bit [1:0]        resp;
    longint unsigned ready;
    int              owner;
    int unsigned     kind;
    int unsigned     nbytes;
  } b_t;

  virtual jice_tb_axi_wr_if vif;
  jice_tb_byte_mem mem;

  // knobs
  int unsigned pct_aw_ready = 100;
  int unsigned pct_w_ready = 100;
  int unsigned pct_b_valid = 100;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 1;
  int unsigned err_pm[NumKinds];
  bit reorder_b = 1'b0;
  bit trace = 1'b0;  // print every burst and response
  bit force_data_err[int];  // owners whose data bursts all get an error response
  bit force_last_data_err[int];  // owners whose burst with the last data byte gets an error

  // writable bytes and what became of them (1 written with OKAY, 2 with an error response)
  region_t region[longint unsigned];
  bit [1:0] wstate[longint unsigned];
  // cycle in which the output block holding a data byte was accepted by the design
  longint unsigned data_avail[longint unsigned];

  // per owner
  int unsigned exp_bytes[int];  // data bytes
  int unsigned tag_bytes[int];  // bytes of a tag that may be written
  int unsigned acked[int];  // data bytes acknowledged
  int unsigned paired[int];  // data bytes in bursts paired so far
  int unsigned tag_written[int];
  int unsigned tag_acked[int];
  longint unsigned last_ack[int];
  longint unsigned last_data_ack[int];  // cycle of the last data write response
  bit wr_err[int];  // a data or tag write got an error response
  bit data_err[int];  // a data write got an error response
  longint unsigned data_err_cyc[int];  // cycle of the first data error response
  bit cpl_err[int];
  int unsigned cpl_acked[int];
  longint unsigned cpl_b_cyc[int];
  bit dropped[int];  // abandoned at a reset of the design alone
  int last_cpl_owner = -1;

  // channel state
  aw_t aws[$];
  w_t wq[$];
  int unsigned wq_last = 0;
  b_t bq[$];
  bit b_hold = 1'b0;
  int b_idx = 0;
  bit aw_wait = 1'b0;
  longint unsigned aw_rise = 0;

  // statistics
  int unsigned n_aw = 0;
  int unsigned n_w = 0;
  int unsigned n_b = 0;
  int unsigned n_bursts[NumKinds];
  int unsigned n_err[NumKinds];
  longint unsigned last_w_cyc = 0;
  int unsigned n_dropped_b = 0;  // responses for abandoned owners
  longint unsigned aw_lag_min = '1;  // least cycles from a data burst's last block to its AW
  int unsigned n_tag_withheld = 0;  // tags not written after a data error
  int unsigned n_tag_forbidden = 0;  // of them, tags that had to be withheld

  function new(virtual jice_tb_axi_wr_if vif_i, jice_tb_byte_mem mem_i);
    vif = vif_i;
    mem = mem_i;
    for (int k = 0; k < NumKinds; k++) begin
      err_pm[k] = 0;
      n_bursts[k] = 0;
      n_err[k] = 0;
    end
  endfunction

  function void allow(longint unsigned a, int owner, int unsigned kind, bit [7:0] val);
    region_t r;
    r.owner = owner;
    r.kind = kind;
    r.val = val;
    region[a] = r;
  endfunction

  function void add_owner(int owner, int unsigned data_n, int unsigned tag_n);
    exp_bytes[owner] = data_n;
    tag_bytes[owner] = tag_n;
    acked[owner] = 0;
    paired[owner] = 0;
    tag_written[owner] = 0;
    tag_acked[owner] = 0;
    last_ack[owner] = 0;
    last_data_ack[owner] = 0;
    wr_err[owner] = 1'b0;
    data_err[owner] = 1'b0;
    cpl_err[owner] = 1'b0;
    cpl_acked[owner] = 0;
    cpl_b_cyc[owner] = 0;
  endfunction

  // Drops the state of an address: region, write state, data delivery and memory content
  function void forget_addr(longint unsigned a);
    region.delete(a);
    wstate.delete(a);
    data_avail.delete(a);
    mem.forget(a);
  endfunction

  // abandoned: the owner's responses may still arrive (reset of the design alone)
  function void forget_owner(int owner, bit abandoned = 1'b0);
    exp_bytes.delete(owner);
    tag_bytes.delete(owner);
    acked.delete(owner);
    paired.delete(owner);
    tag_written.delete(owner);
    tag_acked.delete(owner);
    last_ack.delete(owner);
    last_data_ack.delete(owner);
    wr_err.delete(owner);
    data_err.delete(owner);
    data_err_cyc.delete(owner);
    cpl_err.delete(owner);
    cpl_acked.delete(owner);
    cpl_b_cyc.delete(owner);
    force_data_err.delete(owner);
    force_last_data_err.delete(owner);
    if (abandoned) dropped[owner] = 1'b1;
  endfunction

  function void drive_idle_b();
    vif.b_valid = 1'b0;
    vif.b.id = IdWidth'($urandom());
    vif.b.resp = 2'($urandom());
  endfunction

  function int pick_b();
    int  cand[$];
    bit  blocked;
    for (int i = 0; i < bq.size(); i++) begin
      if (bq[i].ready > jice_tb_report::cycle) continue;
      blocked = 1'b0;
      for (int k = 0; k < i; k++) if (bq[k].id == bq[i].id) blocked = 1'b1;
      if (!blocked) cand.push_back(i);
      if (!reorder_b) break;
    end
    if (cand.size() == 0) return -1;
    return reorder_b ? cand[$urandom_range(cand.size()-1, 0)] : cand[0];
  endfunction

  // Falling clock edge: outputs for the coming rising edge
  function void drive();
    int idx;
    vif.aw_ready = jice_tb_chance(pct_aw_ready);
    vif.w_ready  = jice_tb_chance(pct_w_ready);
    if (b_hold) return;
    idx = pick_b();
    if (idx >= 0 && jice_tb_chance(pct_b_valid)) begin
      vif.b_valid = 1'b1;
      vif.b.id = IdWidth'(bq[idx].id);
      vif.b.resp = bq[idx].resp;
      b_hold = 1'b1;
      b_idx = idx;
    end else begin
      drive_idle_b();
    end
  endfunction

  function void order_check(int owner, aw_t a);
    bit forbid;
    if (!exp_bytes.exists(owner)) begin
      jice_tb_report::fail(
        $sformatf("completion burst at 0x%0h for job %0d, which is not live", a.addr, owner));
      return;
    end
    if (acked[owner] != exp_bytes[owner] || tag_acked[owner] != tag_written[owner]) begin
      jice_tb_report::fail($sformatf(
                           {
                             "completion AW of job %0d (cycle %0d, addr 0x%0h) before ",
                             "the responses of all its data and tag writes: %0d of %0d ",
                             "data bytes and %0d of %0d tag bytes acknowledged"
                           },
                           owner,
                           a.cyc,
                           a.addr,
                           acked[owner],
                           exp_bytes[owner],
                           tag_acked[owner],
                           tag_written[owner]
                           ));
    end else if (exp_bytes[owner] + tag_written[owner] > 0 && last_ack[owner] >= a.cyc) begin
      jice_tb_report::fail($sformatf(
                           {
                             "completion AW of job %0d in cycle %0d, not after the last",
                             " data/tag write response (cycle %0d)"
                           },
                           owner,
                           a.cyc,
                           last_ack[owner]
                           ));
    end
    // Tag rule: all of it, or nothing after a data write error (every data response of the job
    // is in by now)
    forbid = data_err[owner];
    if (tag_written[owner] != 0 && tag_written[owner] != tag_bytes[owner]) begin
      jice_tb_report::fail(
        $sformatf(
        "job %0d: %0d of %0d tag bytes written", owner, tag_written[owner], tag_bytes[owner]));
    end
    if (tag_bytes[owner] != 0 && !data_err[owner] && tag_written[owner] == 0) begin
      jice_tb_report::fail($sformatf("job %0d: tag not written, and no data write failed", owner));
    end
    if (tag_bytes[owner] != 0 && tag_written[owner] == 0) n_tag_withheld++;
    if (tag_bytes[owner] != 0 && forbid) begin
      n_tag_forbidden++;
      if (tag_written[owner] != 0) begin
        jice_tb_report::fail($sformatf(
                             {
                               "job %0d: tag written although a data write failed ",
                               "(error response in cycle %0d)"
                             },
                             owner,
                             data_err_cyc[owner]
                             ));
      end
    end
    if (owner < last_cpl_owner) begin
      jice_tb_report::fail(
        $sformatf("completion of job %0d written after completion of job %0d", owner, last_cpl_owner
        ));
    end
    last_cpl_owner = owner;
  endfunction

  function void tag_order_check(int owner, aw_t a);
    if (acked[owner] != exp_bytes[owner] ||
        (exp_bytes[owner] > 0 && last_data_ack[owner] >= a.cyc)) begin
      jice_tb_report::fail($sformatf(
                           {
                             "tag AW of job %0d (cycle %0d) before the responses of all its ",
                             "data writes: %0d of %0d data bytes acknowledged"
                           },
                           owner,
                           a.cyc,
                           acked[owner],
                           exp_bytes[owner]
                           ));
    end else if (data_err[owner]) begin
      jice_tb_report::fail($sformatf(
                           "tag AW of job %0d (cycle %0d) after a data write error (cycle %0d)",
                           owner,
                           a.cyc,
                           data_err_cyc[owner]
                           ));
    end
  endfunction

  // Pairs the oldest AW with the W beats up to its last beat and applies the burst
  function void process();
    aw_t             a;
    w_t              beats[$];
    w_t              w;
    longint unsigned base;
    longint unsigned x;
    longint unsigned xs[$];
    bit [7:0]        vs[$];
    int              owner;
    int unsigned     kind;
    bit [1:0]        resp;
    b_t              e;
    bit              early_aw;
    bit              last_data;
    bit              avail;
    string           when;
    longint unsigned last_avail;  // last delivery of the burst's data bytes
    early_aw   = 1'b0;
    last_data  = 1'b0;
    last_avail = 0;
    a = aws.pop_front();
    for (int i = 0; i <= a.len; i++) begin
      w = wq.pop_front();
      beats.push_back(w);
      if (w.last) wq_last--;
      if (w.last && i != a.len) begin
        jice_tb_report::fail(
          $sformatf("WLAST on beat %0d of a burst of %0d beats at 0x%0h", i, a.len + 1, a.addr));
        break;
      end
      if (!w.last && i == a.len) begin
        jice_tb_report::fail($sformatf("WLAST missing on beat %0d of the burst at 0x%0h", i, a.addr
                             ));
      end
    end
    base = a.addr & ~longint'(DataBytes - 1);
    owner = -1;
    kind = KindData;
    foreach (beats[i]) begin
      if (beats[i].strb == '0) begin
        jice_tb_report::fail($sformatf("beat %0d of the burst at 0x%0h has no strobe", i, a.addr));
      end
      for (int j = 0; j < DataBytes; j++) begin
        if (!beats[i].strb[j]) continue;
        x = base + longint'(i) * DataBytes + j;
        if (i == 0 && longint'(j) < (a.addr & longint'(DataBytes - 1))) begin
          jice_tb_report::fail($sformatf("strobe on lane %0d below AWADDR 0x%0h", j, a.addr));
        end
        if (!region.exists(x)) begin
          jice_tb_report::fail($sformatf(
                               "write to 0x%0h outside every buffer (burst at 0x%0h)", x, a.addr));
          continue;
        end
        if (owner < 0) begin
          owner = region[x].owner;
          kind = region[x].kind;
        end else if (region[x].owner != owner || region[x].kind != kind) begin
          jice_tb_report::fail($sformatf(
                               {
                                 "burst at 0x%0h mixes buffers ",
                                 "(job %0d kind %0d and job %0d kind %0d)"
                               },
                               a.addr,
                               owner,
                               kind,
                               region[x].owner,
                               region[x].kind
                               ));
        end
        if (wstate.exists(x)) begin
          jice_tb_report::fail($sformatf("byte 0x%0h written twice", x));
        end
        if (region[x].kind == KindData) begin
          avail = data_avail.exists(x);
          if (avail && data_avail[x] > last_avail) last_avail = data_avail[x];
          if (!early_aw && !(avail && data_avail[x] < a.rise)) begin
            early_aw = 1'b1;  // reported once per burst
            when = avail ? $sformatf("cycle %0d", data_avail[x]) : "never";
            jice_tb_report::fail($sformatf(
                                 {
                                   "AW of the burst at 0x%0h valid in cycle %0d before its byte",
                                   " 0x%0h was delivered to the design (%s)"
                                 },
                                 a.addr,
                                 a.rise,
                                 x,
                                 when
                                 ));
          end
        end
        if (region[x].kind != KindCpl && beats[i].data[8*j+:8] != region[x].val) begin
          jice_tb_report::fail($sformatf(
                               "job %0d kind %0d byte 0x%0h: expected 0x%02h, got 0x%02h",
                               region[x].owner,
                               region[x].kind,
                               x,
                               region[x].val,
                               beats[i].data[8*j+:8]
                               ));
        end
        xs.push_back(x);
        vs.push_back(beats[i].data[8*j+:8]);
      end
    end
    if (owner >= 0 && kind == KindData && exp_bytes.exists(owner)) begin
      paired[owner] += xs.size();
      last_data = (paired[owner] == exp_bytes[owner]) && force_last_data_err.exists(owner);
    end
    // A tag is written only once every data write of its job has been answered, none with an
    // error: its AW handshake comes after the B transfer of the job's last data burst
    if (owner >= 0 && kind == KindTag && exp_bytes.exists(owner)) tag_order_check(owner, a);
    resp = AxiRespOkay;
    if (owner >= 0 && (last_data || $urandom_range(
        999, 0
      ) < err_pm[kind] || (kind == KindData && force_data_err.exists(
        owner
      )))) begin
      resp = jice_tb_chance(50) ? AxiRespSlv : AxiRespDec;
    end
    if (owner >= 0 && kind == KindTag && exp_bytes.exists(owner)) tag_written[owner] += xs.size();
    foreach (xs[k]) begin
      wstate[xs[k]] = (resp == AxiRespOkay) ? 2'd1 : 2'd2;
      if (resp == AxiRespOkay) mem.write(xs[k], vs[k]);
    end
    if (owner >= 0 && kind == KindCpl) order_check(owner, a);
    if (owner >= 0 && kind == KindData && !early_aw && a.rise - last_avail < aw_lag_min) begin
      aw_lag_min = a.rise - last_avail;
    end
    n_bursts[kind]++;
    if (resp != AxiRespOkay) n_err[kind]++;
    if (trace) begin
      jice_tb_report::info($sformatf(
                           {
                             "W burst: AW 0x%0h len %0d (AW cycle %0d): ",
                             "job %0d kind %0d, %0d bytes, resp %0d"
                           },
                           a.addr,
                           a.len,
                           a.cyc,
                           owner,
                           kind,
                           xs.size(),
                           resp
                           ));
    end
    e.id = a.id;
    e.resp = resp;
    e.ready = jice_tb_report::cycle + $urandom_range(b_lat_max, b_lat_min);
    e.owner = owner;
    e.kind = kind;
    e.nbytes = xs.size();
    bq.push_back(e);
  endfunction

  function void take_b();
    b_t e;
    e = bq[b_idx];
    bq.delete(b_idx);
    b_hold = 1'b0;
    n_b++;
    if (trace) begin
      jice_tb_report::info(
        $sformatf("B: job %0d kind %0d, %0d bytes, resp %0d", e.owner, e.kind, e.nbytes, e.resp));
    end
    if (e.owner < 0) return;
    if (!exp_bytes.exists(e.owner)) begin
      if (dropped.exists(e.owner)) n_dropped_b++;
      else
        jice_tb_report::fail($sformatf("write response for job %0d, which is not live", e.owner));
      return;
    end
    if (e.kind == KindCpl) begin
      cpl_acked[e.owner] += e.nbytes;
      cpl_b_cyc[e.owner] = jice_tb_report::cycle;
      if (e.resp != AxiRespOkay) cpl_err[e.owner] = 1'b1;
    end else begin
      if (e.kind == KindTag) tag_acked[e.owner] += e.nbytes;
      else begin
        acked[e.owner] += e.nbytes;
        last_data_ack[e.owner] = jice_tb_report::cycle;
      end
      last_ack[e.owner] = jice_tb_report::cycle;
      if (e.resp != AxiRespOkay) wr_err[e.owner] = 1'b1;
      if (e.resp != AxiRespOkay && e.kind == KindData && !data_err[e.owner]) begin
        data_err[e.owner] = 1'b1;
        data_err_cyc[e.owner] = jice_tb_report::cycle;
      end
    end
  endfunction

  // After the falling edge, once the design's outputs settled: transfers of the coming edge
  function void sample ();
    aw_t a;
    w_t  w;
    // The AW payload is held from its first valid cycle to the handshake
    if (vif.aw_valid && !aw_wait) begin
      aw_wait = 1'b1;
      aw_rise = jice_tb_report::cycle;
    end
    if (vif.aw_valid && vif.aw_ready) begin
      a.id = 32'(vif.aw.id);
      a.addr = longint'(vif.aw.addr);
      a.len = 32'(vif.aw.len);
      a.cyc = jice_tb_report::cycle;
      a.rise = aw_rise;
      aws.push_back(a);
      aw_wait = 1'b0;
      n_aw++;
    end
    if (!vif.aw_valid) aw_wait = 1'b0;
    if (vif.w_valid && vif.w_ready) begin
      w.data = vif.w.data;
      w.strb = vif.w.strb;
      w.last = vif.w.last;
      wq.push_back(w);
      if (w.last) wq_last++;
      last_w_cyc = jice_tb_report::cycle;
      n_w++;
    end
    while (aws.size() > 0 && (wq_last > 0 || wq.size() > aws[0].len)) process();
    if (vif.b_valid && vif.b_ready) take_b();
  endfunction

  function void reset();
    aws.delete();
    wq.delete();
    wq_last = 0;
    bq.delete();
    b_hold = 1'b0;
    aw_wait = 1'b0;
    last_cpl_owner = -1;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    drive_idle_b();
  endfunction

  function bit quiet();
    return aws.size() == 0 && wq.size() == 0 && bq.size() == 0 && !b_hold;
  endfunction

  // Reset of the design alone: the bursts it completed stay and answer; a burst without all its
  // AW and W transfers can never complete and is dropped, as a reset-aware interconnect would
  // abort it; the completion order starts again with the jobs after the reset
  function void dut_reset();
    aws.delete();
    wq.delete();
    wq_last = 0;
    aw_wait = 1'b0;
    last_cpl_owner = -1;
  endfunction

endclass : jice_tb_axi_wr_slave
