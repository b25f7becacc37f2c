// AXI4 slave memory agent on the master port of jice_top (core clock domain).
//
// Reads: every AR gets a latency drawn from [rd_lat_min, rd_lat_max] cycles; the oldest burst of
// each ID becomes eligible after its latency and R beats are chosen at random among the eligible
// IDs (out of order across IDs, in order within an ID; with interleave set, beats of different
// IDs interleave). Writes: W beats are taken independently of AW (W may lead AW) and paired in
// AW order; when all beats of a burst are in, its strobed bytes are written (unless the burst
// gets an error response) and its B is queued after b_lat_min..b_lat_max cycles, B responses
// leaving out of order across IDs. Every channel has random backpressure: *_ready_pct is the
// chance of READY (AR, AW, W) or of offering the next beat (R, B) on a cycle. On top of it each
// channel has long stalls: in a cycle without one, a stall starts with the chance
// stall_per_million / 10^6 and holds READY (AR, AW, W) low, or offers no new beat (R, B; a beat
// already offered stays valid, as AXI4 requires), for stall_min..stall_max cycles. Responses
// use the AXI4 encodings of the specification's constants (jice_ref_spec). For the performance
// test it counts, from perf_clear() on, the R beats with the cycles of the first and last, and
// the most read bursts outstanding (AR taken, last R beat not yet sent).
class jice_axi_slave;

  localparam int unsigned NumIds = 2 ** IdWidth;

  // Channels, for the long stalls
  typedef enum int unsigned {
    ChAr = 0,
    ChR  = 1,
    ChAw = 2,
    ChW  = 3,
    ChB  = 4
  } chan_e;
  localparam int unsigned NumChans = 5;

  typedef struct {
    bit [IdWidth-1:0] id;
    longint unsigned  addr;
    int unsigned      len;
    int unsigned      size;
    longint unsigned  ready_cycle;
    int unsigned      beat;
    bit [1:0]         resp[$];
  } rd_burst_t;

  typedef struct {
    bit [IdWidth-1:0] id;
    longint unsigned  addr;
    int unsigned      len;
    int unsigned      size;
    longint unsigned  cycle;
  } aw_t;

  // Address and protection type of one accepted AR or AW (the protection log)
  typedef struct {
    bit              write;
    longint unsigned addr;
    bit [2:0]        prot;
  } prot_rec_t;

  typedef struct {
    bit [SpecDataWidth-1:0] data;
    bit [StrbWidth-1:0] strb;
    bit                 last;
    longint unsigned    cycle;
  } w_beat_t;

  typedef struct {
    bit [IdWidth-1:0] id;
    bit [1:0]         resp;
    longint unsigned  ready_cycle;
    jice_axi_wr_rec   rec;
    longint unsigned  err_addr[$];  // bus words of the beats with an error response
    int unsigned      err_pos[$];  // their places in the burst (beat_pos)
  } b_t;

  virtual jice_axi_if vif;
  jice_axi_mem        mem;

  // Configuration
  int unsigned        rd_lat_min                                         = 1;
  int unsigned        rd_lat_max                                         = 1;
  int unsigned        b_lat_min                                          = 1;
  int unsigned        b_lat_max                                          = 1;
  int unsigned        ar_ready_pct                                       = 100;
  int unsigned        aw_ready_pct                                       = 100;
  int unsigned        w_ready_pct                                        = 100;
  int unsigned        r_valid_pct                                        = 100;
  int unsigned        b_valid_pct                                        = 100;
  bit                 interleave                                         = 1'b0;
  bit                 out_of_order                                       = 1'b1;
  int unsigned        stall_per_million                                  = 0;
  int unsigned        stall_min                                          = 100;
  int unsigned        stall_max                                          = 600;

  // State
  rd_burst_t          rd_q                               [  NumIds] [$];
  aw_t                aw_q                               [       $];
  w_beat_t            w_q                                [       $];
  int unsigned        w_lasts;  // complete bursts in w_q
  b_t                 b_q                                [  NumIds] [$];
  jice_axi_wr_rec     wr_log                             [       $];
  bit                 log_writes                                         = 1'b1;
  prot_rec_t          prot_log                           [       $];
  bit                 log_prot                                           = 1'b0;

  // Statistics
  longint unsigned    rd_bursts;
  longint unsigned    rd_beats;
  longint unsigned    wr_bursts;
  longint unsigned    wr_beats;
  longint unsigned    now;
  // Read measurement window (perf_clear() opens it): R beats and the cycles of the first and
  // last of them, bursts outstanding (AR taken, last R beat not yet sent) now and at most, and
  // the longest burst seen
  longint unsigned    rd_outstanding;
  longint unsigned    rd_outstanding_peak;
  longint unsigned    rd_win_beats;
  longint unsigned    rd_win_first;
  longint unsigned    rd_win_last;
  int unsigned        rd_burst_beats_max;
  int unsigned        stall_left                         [NumChans];
  // Error responses the engine took (R beats, B responses), by bus word address: bits 3:0 the
  // places of the beat in its burst (1 << beat_pos), bit 4 SLVERR, bit 5 DECERR; read by the
  // coverage (take_err) once the job the word belongs to has completed
  int unsigned        err_beats[longint unsigned];
  longint unsigned    long_stalls                        [NumChans];
  longint unsigned    long_stall_cycles                  [NumChans];

  function new(virtual jice_axi_if vif, jice_axi_mem mem);
    this.vif = vif;
    this.mem = mem;
    foreach (long_stalls[c]) begin
      long_stalls[c]       = 0;
      long_stall_cycles[c] = 0;
    end
    clear_state();
    perf_clear();
  endfunction

  // Open a new read measurement window (the bursts outstanding now count towards its peak)
  function void perf_clear();
    rd_outstanding_peak = rd_outstanding;
    rd_win_beats        = 0;
    rd_win_first        = '1;
    rd_win_last         = 0;
    rd_burst_beats_max  = 0;
  endfunction

  // Backpressure and latency presets
  function void set_ideal(int unsigned rd_lat = 1);
    rd_lat_min   = rd_lat;
    rd_lat_max   = rd_lat;
    b_lat_min    = 1;
    b_lat_max    = 1;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    r_valid_pct  = 100;
    b_valid_pct  = 100;
    interleave   = 1'b0;
    stall_per_million = 0;
  endfunction

  // Random latency and backpressure on every channel, with long stalls of stall_min..stall_max
  // cycles (about one per 5,000 cycles on each channel unless stall_ppm says otherwise)
  function void set_random(int unsigned lat_max = 60, int unsigned ready_pct = 70,
                           int unsigned stall_ppm = 200);
    rd_lat_min   = 1;
    rd_lat_max   = lat_max;
    b_lat_min    = 1;
    b_lat_max    = lat_max / 2 + 1;
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct  = ready_pct;
    r_valid_pct  = ready_pct;
    b_valid_pct  = ready_pct;
    interleave   = 1'b1;
    stall_per_million = stall_ppm;
  endfunction

  function void clear_state();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_q.delete();
    w_lasts        = 0;
    rd_outstanding = 0;
    foreach (stall_left[c]) stall_left[c] = 0;
  endfunction

  // One cycle of the long-stall state of a channel: 1 while the channel is stalled
  function bit stalled(chan_e c);
    if (stall_left[c] == 0 && stall_per_million != 0 && $urandom_range(
        999_999
      ) < stall_per_million) begin
      stall_left[c] = draw(stall_min, stall_max);
      long_stalls[c]++;
    end
    if (stall_left[c] == 0) return 1'b0;
    stall_left[c]--;
    long_stall_cycles[c]++;
    return 1'b1;
  endfunction

  function string stall_report();
    string s;
    string names[NumChans] = '{"AR", "R", "AW", "W", "B"};
    s = "AXI long stalls:";
    foreach (names[c]) begin
      s = {s, $sformatf(" %s %0d (%0d cycles)", names[c], long_stalls[c], long_stall_cycles[c])};
    end
    return s;
  endfunction

  function bit idle();
    foreach (rd_q[i]) if (rd_q[i].size() != 0) return 1'b0;
    foreach (b_q[i]) if (b_q[i].size() != 0) return 1'b0;
    return (aw_q.size() == 0) && (w_q.size() == 0);
  endfunction

  static function longint unsigned beat_addr(longint unsigned addr, int unsigned size,
                                             int unsigned n);
    longint unsigned aligned;
    aligned = addr & ~((64'd1 << size) - 1);
    return (n == 0) ? addr : aligned + (longint'(n) << size);
  endfunction

  function int unsigned draw(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : $urandom_range(hi, lo);
  endfunction

  // Place of beat n in a burst of len + 1 beats: 0 the only beat, 1 first, 2 middle, 3 last
  static function int unsigned beat_pos(int unsigned n, int unsigned len);
    if (len == 0) return 0;
    if (n == 0) return 1;
    return (n == len) ? 3 : 2;
  endfunction

  // An error response on the bus word at addr, beat place pos, taken by the engine
  function void note_err(longint unsigned addr, int unsigned pos, bit [1:0] resp);
    longint unsigned w;
    w = addr & ~longint'(StrbWidth - 1);
    if (!err_beats.exists(w)) err_beats[w] = 0;
    err_beats[w] |= (1 << pos);
    if (resp == jice_ref_spec::AxiRespSlv) err_beats[w] |= 32'h10;
    if (resp == jice_ref_spec::AxiRespDec) err_beats[w] |= 32'h20;
  endfunction

  // The error responses seen on the bus word of addr (0: none), forgotten once read
  function int unsigned take_err(longint unsigned addr);
    longint unsigned w;
    int unsigned     m;
    w = addr & ~longint'(StrbWidth - 1);
    if (!err_beats.exists(w)) return 0;
    m = err_beats[w];
    err_beats.delete(w);
    return m;
  endfunction

  function bit chance(int unsigned pct);
    return (pct >= 100) ? 1'b1 : ($urandom_range(99) < pct);
  endfunction

  task run();
    fork
      clock_loop();
      ar_loop();
      r_loop();
      aw_loop();
      w_loop();
      b_loop();
    join_none
  endtask

  task clock_loop();
    forever begin
      @(vif.slv_cb);
      now = vif.slv_cb.cycle;
      if (!vif.slv_cb.rst_n) clear_state();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Read address and data
  // ---------------------------------------------------------------------------------------------
  task ar_loop();
    bit rdy;
    rdy = 1'b0;
    vif.slv_cb.arready <= 1'b0;
    forever begin
      @(vif.slv_cb);
      if (!vif.slv_cb.rst_n) begin
        rdy = 1'b0;
        vif.slv_cb.arready <= 1'b0;
        continue;
      end
      if (rdy && vif.slv_cb.arvalid) accept_ar();
      rdy = !stalled(ChAr) && chance(ar_ready_pct);
      vif.slv_cb.arready <= rdy;
    end
  endtask

  function void accept_ar();
    rd_burst_t       b;
    longint unsigned lo[$];
    longint unsigned hi[$];
    b.id          = vif.slv_cb.arid;
    b.addr        = longint'(vif.slv_cb.araddr);
    b.len         = int'(vif.slv_cb.arlen);
    b.size        = int'(vif.slv_cb.arsize);
    if (log_prot) prot_log.push_back('{1'b0, b.addr, vif.slv_cb.arprot});
    b.ready_cycle = vif.slv_cb.cycle + draw(rd_lat_min, rd_lat_max);
    b.beat        = 0;
    // a read beat answers for its whole bus word
    for (int unsigned n = 0; n <= b.len; n++) begin
      longint unsigned a;
      a = beat_addr(b.addr, b.size, n) & ~longint'(StrbWidth - 1);
      lo.push_back(a);
      hi.push_back(a + StrbWidth);
    end
    mem.burst_resp(1'b0, lo, hi, b.resp);
    rd_q[b.id].push_back(b);
    rd_bursts++;
    rd_outstanding++;
    if (rd_outstanding > rd_outstanding_peak) rd_outstanding_peak = rd_outstanding;
    if (b.len + 1 > rd_burst_beats_max) rd_burst_beats_max = b.len + 1;
  endfunction

  task r_loop();
    bit              stall;
    bit              presenting;
    int              cur_id;
    bit [IdWidth-1:0] id;
    presenting = 1'b0;
    cur_id     = -1;
    vif.slv_cb.rvalid <= 1'b0;
    forever begin
      @(vif.slv_cb);
      if (!vif.slv_cb.rst_n) begin
        presenting = 1'b0;
        cur_id     = -1;
        vif.slv_cb.rvalid <= 1'b0;
        continue;
      end
      if (presenting && vif.slv_cb.rready) begin
        presenting = 1'b0;
        rd_beats++;
        rd_win_beats++;
        if (vif.slv_cb.cycle < rd_win_first) rd_win_first = vif.slv_cb.cycle;
        rd_win_last = vif.slv_cb.cycle;
        id = IdWidth'(cur_id);
        if (rd_q[id][0].resp[rd_q[id][0].beat] != jice_ref_spec::AxiRespOkay) begin
          note_err(beat_addr(rd_q[id][0].addr, rd_q[id][0].size, rd_q[id][0].beat), beat_pos(
                   rd_q[id][0].beat, rd_q[id][0].len), rd_q[id][0].resp[rd_q[id][0].beat]);
        end
        if (rd_q[id][0].beat == rd_q[id][0].len) begin
          void'(rd_q[id].pop_front());
          rd_outstanding--;
          cur_id = -1;
        end else begin
          rd_q[id][0].beat++;
        end
      end
      stall = stalled(ChR);
      if (!presenting) begin
        int next;
        next = pick_read(cur_id);
        if (next >= 0 && !stall && chance(r_valid_pct)) begin
          cur_id     = next;
          presenting = 1'b1;
          drive_r(IdWidth'(next));
        end else begin
          vif.slv_cb.rvalid <= 1'b0;
        end
      end
    end
  endtask

  // Next ID to send a beat for: -1 if none is ready. Without interleaving a started burst
  // continues until its last beat.
  function int pick_read(int cur_id);
    int cand[$];
    if (!interleave && cur_id >= 0) return cur_id;
    for (int i = 0; i < int'(NumIds); i++) begin
      if (rd_q[i].size() != 0 && rd_q[i][0].ready_cycle <= vif.slv_cb.cycle + 1) begin
        cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    if (!out_of_order) begin
      // oldest first: smallest ready cycle
      int best;
      best = cand[0];
      foreach (cand[k]) begin
        if (rd_q[cand[k]][0].ready_cycle < rd_q[best][0].ready_cycle) best = cand[k];
      end
      return best;
    end
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function void drive_r(bit [IdWidth-1:0] id);
    bit [SpecDataWidth-1:0] data;
    longint unsigned    base;
    rd_burst_t          b;
    b    = rd_q[id][0];
    base = beat_addr(b.addr, b.size, b.beat) & ~longint'(StrbWidth - 1);
    for (int unsigned i = 0; i < StrbWidth; i++) data[8*i+:8] = mem.read_byte(base + i);
    vif.slv_cb.rvalid <= 1'b1;
    vif.slv_cb.rid    <= id;
    vif.slv_cb.rdata  <= data;
    vif.slv_cb.rresp  <= b.resp[b.beat];
    vif.slv_cb.rlast  <= (b.beat == b.len);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write address, data and response
  // ---------------------------------------------------------------------------------------------
  task aw_loop();
    bit rdy;
    rdy = 1'b0;
    vif.slv_cb.awready <= 1'b0;
    forever begin
      @(vif.slv_cb);
      if (!vif.slv_cb.rst_n) begin
        rdy = 1'b0;
        vif.slv_cb.awready <= 1'b0;
        continue;
      end
      if (rdy && vif.slv_cb.awvalid) begin
        aw_t a;
        a.id    = vif.slv_cb.awid;
        a.addr  = longint'(vif.slv_cb.awaddr);
        a.len   = int'(vif.slv_cb.awlen);
        a.size  = int'(vif.slv_cb.awsize);
        if (log_prot) prot_log.push_back('{1'b1, a.addr, vif.slv_cb.awprot});
        a.cycle = vif.slv_cb.cycle;
        aw_q.push_back(a);
      end
      rdy = !stalled(ChAw) && chance(aw_ready_pct);
      vif.slv_cb.awready <= rdy;
    end
  endtask

  task w_loop();
    bit rdy;
    rdy = 1'b0;
    vif.slv_cb.wready <= 1'b0;
    forever begin
      @(vif.slv_cb);
      if (!vif.slv_cb.rst_n) begin
        rdy = 1'b0;
        vif.slv_cb.wready <= 1'b0;
        continue;
      end
      if (rdy && vif.slv_cb.wvalid) begin
        w_beat_t w;
        w.data  = vif.slv_cb.wdata;
        w.strb  = vif.slv_cb.wstrb;
        w.last  = vif.slv_cb.wlast;
        w.cycle = vif.slv_cb.cycle;
        w_q.push_back(w);
        wr_beats++;
        if (w.last) w_lasts++;
      end
      rdy = !stalled(ChW) && chance(w_ready_pct);
      vif.slv_cb.wready <= rdy;
    end
  endtask

  // Write one complete burst into memory and queue its response
  function void commit_write();
    aw_t             a;
    jice_axi_wr_rec  rec;
    longint unsigned lo[$];
    longint unsigned hi[$];
    bit [1:0]        resp[$];
    w_beat_t         beats[$];
    b_t              b;
    a = aw_q.pop_front();
    do begin
      beats.push_back(w_q.pop_front());
    end while (!beats[$].last && w_q.size() != 0);
    w_lasts--;
    rec          = new();
    rec.addr     = a.addr;
    rec.beats    = beats.size();
    rec.aw_cycle = a.cycle;
    rec.w_first  = beats[0].cycle;
    rec.w_last   = beats[$].cycle;
    rec.lo       = '1;
    rec.hi       = 0;
    rec.nbytes   = 0;
    // strobed byte range of every beat
    foreach (beats[n]) begin
      longint unsigned base;
      longint unsigned blo;
      longint unsigned bhi;
      base = beat_addr(a.addr, a.size, n) & ~longint'(StrbWidth - 1);
      blo  = '1;
      bhi  = 0;
      for (int unsigned i = 0; i < StrbWidth; i++) begin
        if (beats[n].strb[i]) begin
          if (base + i < blo) blo = base + i;
          bhi = base + i + 1;
        end
      end
      if (bhi == 0) blo = 0;
      lo.push_back(blo);
      hi.push_back(bhi);
    end
    mem.burst_resp(1'b1, lo, hi, resp);
    rec.resp = jice_ref_spec::AxiRespOkay;
    foreach (resp[n])
    if (resp[n] != jice_ref_spec::AxiRespOkay && rec.resp == jice_ref_spec::AxiRespOkay)
      rec.resp = resp[n];
    foreach (beats[n]) begin
      longint unsigned base;
      base = beat_addr(a.addr, a.size, n) & ~longint'(StrbWidth - 1);
      for (int unsigned i = 0; i < StrbWidth; i++) begin
        if (beats[n].strb[i]) begin
          longint unsigned ba;
          ba = base + i;
          if (ba < rec.lo) rec.lo = ba;
          if (ba + 1 > rec.hi) rec.hi = ba + 1;
          rec.nbytes++;
          if (!mem.wr_allowed(ba)) begin
            mem.stray_writes++;
            jice_env_report::error(
              $sformatf(
              "AXI write outside every buffer: byte 0x%0h (burst at 0x%0h, beat %0d)", ba, a.addr, n
              ));
          end
          // a burst with an error response leaves memory unchanged
          if (rec.resp == jice_ref_spec::AxiRespOkay) mem.write_byte(ba, beats[n].data[8*i+:8]);
        end
      end
    end
    if (rec.nbytes == 0) rec.lo = a.addr;
    if (log_writes) wr_log.push_back(rec);
    b.id          = a.id;
    b.resp        = rec.resp;
    b.ready_cycle = vif.slv_cb.cycle + draw(b_lat_min, b_lat_max);
    b.rec         = rec;
    foreach (resp[n]) begin
      if (resp[n] != jice_ref_spec::AxiRespOkay) begin
        b.err_addr.push_back(beat_addr(a.addr, a.size, n));
        b.err_pos.push_back(beat_pos(n, beats.size() - 1));
      end
    end
    b_q[a.id].push_back(b);
    wr_bursts++;
  endfunction

  task b_loop();
    bit              stall;
    bit              presenting;
    int              cur_id;
    presenting = 1'b0;
    cur_id     = -1;
    vif.slv_cb.bvalid <= 1'b0;
    forever begin
      @(vif.slv_cb);
      if (!vif.slv_cb.rst_n) begin
        presenting = 1'b0;
        cur_id     = -1;
        vif.slv_cb.bvalid <= 1'b0;
        continue;
      end
      // bursts whose data is complete
      while (aw_q.size() != 0 && w_lasts != 0) commit_write();
      stall = stalled(ChB);
      if (presenting && vif.slv_cb.bready) begin
        b_t b;
        b = b_q[cur_id].pop_front();
        b.rec.b_cycle = vif.slv_cb.cycle;
        b.rec.b_done  = 1'b1;
        presenting    = 1'b0;
        if (b.resp != jice_ref_spec::AxiRespOkay) begin
          foreach (b.err_addr[k]) note_err(b.err_addr[k], b.err_pos[k], b.resp);
        end
      end
      if (!presenting) begin
        int cand[$];
        for (int i = 0; i < int'(NumIds); i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].ready_cycle <= vif.slv_cb.cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && !stall && chance(b_valid_pct)) begin
          cur_id     = out_of_order ? cand[$urandom_range(cand.size() - 1)] : cand[0];
          presenting = 1'b1;
          vif.slv_cb.bvalid <= 1'b1;
          vif.slv_cb.bid    <= IdWidth'(cur_id);
          vif.slv_cb.bresp  <= b_q[cur_id][0].resp;
        end else begin
          vif.slv_cb.bvalid <= 1'b0;
        end
      end
    end
  endtask

  // Write bursts whose strobed bytes touch [lo, hi); removed from the log
  function void take_writes(longint unsigned lo, longint unsigned hi, ref jice_axi_wr_rec recs[$]);
    jice_axi_wr_rec keep[$];
    foreach (wr_log[i]) begin
      bit touch;
      touch = (wr_log[i].nbytes != 0) ? (wr_log[i].lo < hi && lo < wr_log[i].hi) :
                                        (wr_log[i].addr >= lo && wr_log[i].addr < hi);
      if (touch) begin
        recs.push_back(wr_log[i]);
      end else begin
        keep.push_back(wr_log[i]);
      end
    end
    wr_log = keep;
  endfunction

  // Forget logged writes (after a reset dropped the jobs they belonged to)
  function void clear_log();
    wr_log.delete();
  endfunction

endclass : jice_axi_slave
