// AXI4 read slave of the testbench over jice_tb_byte_mem. Each accepted AR becomes an
// outstanding burst whose first beat may be driven lat cycles after the AR handshake (lat drawn
// from lat_min..lat_max; lat_min = lat_max gives a fixed latency). Beats of different IDs leave
// in any order when reorder is set and interleave between beats when interleave is set; beats
// of one ID keep AR order. R may stall (pct_r_valid) and a driven beat is held until r_ready.
// AR backpressure: pct_ar_ready. Error injection: a beat whose beat-aligned address is in
// err_map returns that response (SLVERR or DECERR) with random data.
// Checks: outstanding bursts (AR accepted, RLAST not yet transferred) never above max_bursts,
// no ARID reused while a burst with that ID is outstanding.
// Statistics: bursts, beats, error beats per beat position in the burst and per response.
class jice_tb_axi_rd_slave;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;   // beat-aligned address of beat 0
    int unsigned     len;    // ARLEN
    int unsigned     beat;   // next beat to drive
    longint unsigned ready;  // first cycle in which a beat may be driven
    longint unsigned seq;
  } burst_t;

  virtual jice_tb_axi_rd_if vif;
  jice_tb_byte_mem mem;

  // knobs
  int unsigned lat_min = 1;
  int unsigned lat_max = 1;
  int unsigned pct_ar_ready = 100;
  int unsigned pct_r_valid = 100;
  bit reorder = 1'b0;
  bit interleave = 1'b0;
  int unsigned max_bursts;

  // injected errors by beat-aligned address
  bit [1:0] err_map[longint unsigned];

  // state
  burst_t bursts[$];
  longint unsigned seq_next = 0;
  bit r_hold = 1'b0;
  longint unsigned r_seq = 0;
  bit cur_ok = 1'b0;
  longint unsigned cur_seq = 0;

  // statistics
  int unsigned n_ar = 0;
  int unsigned n_beats = 0;
  int unsigned n_err_beats = 0;
  int unsigned n_slverr = 0;
  int unsigned n_decerr = 0;
  int unsigned max_out = 0;
  int unsigned n_ooo_beats = 0;  // beats of a burst other than the oldest outstanding one
  int unsigned n_switch_beats = 0;  // beats of a burst other than the one of the previous
                                    // beat, while that one had beats left (interleaving)
  bit prev_open = 1'b0;
  longint unsigned prev_seq = 0;
  int unsigned err_pos[AxiMaxBurstBeats];

  function new(virtual jice_tb_axi_rd_if vif_i, jice_tb_byte_mem mem_i, int unsigned max_bursts_i);
    vif = vif_i;
    mem = mem_i;
    max_bursts = max_bursts_i;
    foreach (err_pos[i]) err_pos[i] = 0;
  endfunction

  function void set_err(longint unsigned addr, bit [1:0] resp);
    err_map[addr&~longint'(DataBytes-1)] = resp;
  endfunction

  function bit beat_err(longint unsigned addr);
    return err_map.exists(addr & ~longint'(DataBytes - 1));
  endfunction

  function int find(longint unsigned seq);
    foreach (bursts[i]) if (bursts[i].seq == seq) return i;
    return -1;
  endfunction

  // Burst whose next beat goes out now, or -1
  function int pick();
    int cand[$];
    int idx;
    bit blocked;
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].ready > jice_tb_report::cycle) continue;
      blocked = 1'b0;
      for (int k = 0; k < i; k++) if (bursts[k].id == bursts[i].id) blocked = 1'b1;
      if (!blocked) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    if (!interleave && cur_ok) begin
      foreach (cand[k]) if (bursts[cand[k]].seq == cur_seq) return cand[k];
    end
    idx = reorder ? cand[$urandom_range(cand.size() - 1, 0)] : cand[0];
    cur_ok = 1'b1;
    cur_seq = bursts[idx].seq;
    return idx;
  endfunction

  function void drive_idle_r();
    vif.r_valid = 1'b0;
    vif.r.id = IdWidth'($urandom());
    vif.r.resp = 2'($urandom());
    vif.r.last = 1'($urandom());
    for (int j = 0; j < DataWidth / 32; j++) vif.r.data[32*j+:32] = $urandom();
  endfunction

  function void present(int idx);
    burst_t          b;
    longint unsigned ba;
    bit [1:0]        resp;
    b = bursts[idx];
    ba = b.addr + longint'(b.beat) * DataBytes;
    resp = err_map.exists(ba) ? err_map[ba] : AxiRespOkay;
    vif.r_valid = 1'b1;
    vif.r.id = IdWidth'(b.id);
    vif.r.resp = resp;
    vif.r.last = (b.beat == b.len);
    for (int j = 0; j < DataBytes; j++) begin
      vif.r.data[8*j+:8] = (resp == AxiRespOkay) ? mem.read(ba + j) : 8'($urandom());
    end
    r_hold = 1'b1;
    r_seq = b.seq;
  endfunction

  // Falling clock edge: outputs for the coming rising edge
  function void drive();
    int idx;
    vif.ar_ready = jice_tb_chance(pct_ar_ready);
    if (r_hold) return;
    idx = pick();
    if (idx >= 0 && jice_tb_chance(pct_r_valid)) present(idx);
    else drive_idle_r();
  endfunction

  function void accept_ar();
    burst_t b;
    if (bursts.size() >= max_bursts) begin
      jice_tb_report::fail(
        $sformatf("AR accepted with %0d bursts outstanding (limit %0d)", bursts.size(), max_bursts
        ));
    end
    foreach (bursts[i]) begin
      if (bursts[i].id == 32'(vif.ar.id)) begin
        jice_tb_report::fail($sformatf(
                             "ARID %0d reused while a burst with it is outstanding", vif.ar.id));
      end
    end
    b.id = 32'(vif.ar.id);
    b.addr = longint'(vif.ar.addr) & ~longint'(DataBytes - 1);
    b.len = 32'(vif.ar.len);
    b.beat = 0;
    b.ready = jice_tb_report::cycle + $urandom_range(lat_max, lat_min);
    b.seq = seq_next++;
    bursts.push_back(b);
    n_ar++;
    if (bursts.size() > max_out) max_out = bursts.size();
  endfunction

  // After the falling edge, once the design's outputs settled: transfers of the coming edge
  function void sample ();
    int idx;
    if (vif.r_valid && vif.r_ready) begin
      idx = find(r_seq);
      n_beats++;
      if (idx != 0) n_ooo_beats++;
      if (prev_open && prev_seq != r_seq) n_switch_beats++;
      if (vif.r.resp != AxiRespOkay) begin
        n_err_beats++;
        err_pos[bursts[idx].beat]++;
        if (vif.r.resp == AxiRespSlv) n_slverr++;
        else n_decerr++;
      end
      bursts[idx].beat++;
      prev_seq = r_seq;
      prev_open = bursts[idx].beat <= bursts[idx].len;
      if (bursts[idx].beat > bursts[idx].len) begin
        bursts.delete(idx);
        if (cur_ok && cur_seq == r_seq) cur_ok = 1'b0;
      end
      r_hold = 1'b0;
    end
    if (vif.ar_valid && vif.ar_ready) accept_ar();
  endfunction

  function void reset();
    bursts.delete();
    r_hold = 1'b0;
    prev_open = 1'b0;
    cur_ok = 1'b0;
    vif.ar_ready = 1'b0;
    drive_idle_r();
  endfunction

  function bit quiet();
    return bursts.size() == 0 && !r_hold;
  endfunction

endclass : jice_tb_axi_rd_slave
