// AXI4 write slave of the testbench over jice_tb_byte_mem. The test registers every byte that
// may be written (region: owner job, kind data/tag/completion, expected value) and, per owner,
// the data and tag bytes whose write responses must all precede the owner's completion AW.
// AW and W are accepted independently (pct_aw_ready, pct_w_ready; W may lead AW); the k-th W
// burst (delimited by WLAST) pairs with the k-th AW. A paired burst is checked and applied:
// WLAST exactly on beat AWLEN, strobes non-zero on every beat, none below AWADDR on the first
// beat, every strobed byte inside a registered region, one owner and kind per burst, no byte
// written twice, data and tag bytes equal to their expected values. Its response is SLVERR or
// DECERR with probability err_pm[kind] per mille (memory then keeps its old bytes), else OKAY;
// it leaves b_lat_min..b_lat_max cycles later, in AW order per ID (reorder_b lets different IDs
// overtake each other), held until b_ready.
// Ordering check: when a completion burst of owner J is paired, every data and tag byte of J
// must have been acknowledged by a B transferred in a cycle before the completion's AW
// handshake, and completion owners never decrease (completions in job order).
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
    longint unsigned cyc;  // AW handshake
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

  // writable bytes and what became of them (1 written with OKAY, 2 with an error response)
  region_t region[longint unsigned];
  bit [1:0] wstate[longint unsigned];

  // per owner
  int unsigned exp_bytes[int];
  int unsigned acked[int];
  longint unsigned last_ack[int];
  bit wr_err[int];
  bit cpl_err[int];
  int unsigned cpl_acked[int];
  longint unsigned cpl_b_cyc[int];
  int last_cpl_owner = -1;

  // channel state
  aw_t aws[$];
  w_t wq[$];
  int unsigned wq_last = 0;
  b_t bq[$];
  bit b_hold = 1'b0;
  int b_idx = 0;

  // statistics
  int unsigned n_aw = 0;
  int unsigned n_w = 0;
  int unsigned n_b = 0;
  int unsigned n_bursts[NumKinds];
  int unsigned n_err[NumKinds];
  longint unsigned last_w_cyc = 0;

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

  function void add_owner(int owner, int unsigned nbytes);
    exp_bytes[owner] = nbytes;
    acked[owner] = 0;
    last_ack[owner] = 0;
    wr_err[owner] = 1'b0;
    cpl_err[owner] = 1'b0;
    cpl_acked[owner] = 0;
    cpl_b_cyc[owner] = 0;
  endfunction

  // Drops the state of an address: region, write state and memory content
  function void forget_addr(longint unsigned a);
    region.delete(a);
    wstate.delete(a);
    mem.forget(a);
  endfunction

  function void forget_owner(int owner);
    exp_bytes.delete(owner);
    acked.delete(owner);
    last_ack.delete(owner);
    wr_err.delete(owner);
    cpl_err.delete(owner);
    cpl_acked.delete(owner);
    cpl_b_cyc.delete(owner);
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
    if (!exp_bytes.exists(owner)) begin
      jice_tb_report::fail(
        $sformatf("completion burst at 0x%0h for job %0d, which is not live", a.addr, owner));
      return;
    end
    if (acked[owner] != exp_bytes[owner]) begin
      jice_tb_report::fail($sformatf(
                           {
                             "completion AW of job %0d (cycle %0d, addr 0x%0h) before ",
                             "the responses of all its data and tag writes: %0d of %0d ",
                             "bytes acknowledged"
                           },
                           owner,
                           a.cyc,
                           a.addr,
                           acked[owner],
                           exp_bytes[owner]
                           ));
    end else if (exp_bytes[owner] > 0 && last_ack[owner] >= a.cyc) begin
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
    if (owner < last_cpl_owner) begin
      jice_tb_report::fail(
        $sformatf("completion of job %0d written after completion of job %0d", owner, last_cpl_owner
        ));
    end
    last_cpl_owner = owner;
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
    resp = AxiRespOkay;
    if (owner >= 0 && $urandom_range(999, 0) < err_pm[kind]) begin
      resp = jice_tb_chance(50) ? AxiRespSlv : AxiRespDec;
    end
    foreach (xs[k]) begin
      wstate[xs[k]] = (resp == AxiRespOkay) ? 2'd1 : 2'd2;
      if (resp == AxiRespOkay) mem.write(xs[k], vs[k]);
    end
    if (owner >= 0 && kind == KindCpl) order_check(owner, a);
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
      jice_tb_report::fail($sformatf("write response for job %0d, which is not live", e.owner));
      return;
    end
    if (e.kind == KindCpl) begin
      cpl_acked[e.owner] += e.nbytes;
      cpl_b_cyc[e.owner] = jice_tb_report::cycle;
      if (e.resp != AxiRespOkay) cpl_err[e.owner] = 1'b1;
    end else begin
      acked[e.owner] += e.nbytes;
      last_ack[e.owner] = jice_tb_report::cycle;
      if (e.resp != AxiRespOkay) wr_err[e.owner] = 1'b1;
    end
  endfunction

  // After the falling edge, once the design's outputs settled: transfers of the coming edge
  function void sample ();
    aw_t a;
    w_t  w;
    if (vif.aw_valid && vif.aw_ready) begin
      a.id = 32'(vif.aw.id);
      a.addr = longint'(vif.aw.addr);
      a.len = 32'(vif.aw.len);
      a.cyc = jice_tb_report::cycle;
      aws.push_back(a);
      n_aw++;
    end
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
    last_cpl_owner = -1;
    vif.aw_ready = 1'b0;
    vif.w_ready = 1'b0;
    drive_idle_b();
  endfunction

  function bit quiet();
    return aws.size() == 0 && wq.size() == 0 && bq.size() == 0 && !b_hold;
  endfunction

endclass : jice_tb_axi_wr_slave
