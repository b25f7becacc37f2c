// AXI4-Stream sink and scoreboard of the inline port test. Drives tready (a chance per cycle and
// optional long stalls), collects the egress frames and checks each against the next expected
// frame: every byte, the length, tkeep (all ones but on the last beat, contiguous from bit 0 on
// it), tlast, tuser (zero but on the last beat, the expected flags there). Continuity: a frame
// whose ingress beats were taken on consecutive cycles must leave without a cycle of tready
// high and tvalid low between its first and last beat. Measures the cycles from a frame's first
// ingress beat to its first egress beat (frames sent into an empty port) and from the egress
// beat with the last payload byte to the beat with the last ICV byte (protect).
class jice_tb_inl_sink;

  virtual jice_tb_inl_if vif;
  jice_tb_inl_frame exp_q[$];
  int unsigned pct_ready = 100;
  bit check_continuity = 1'b1;  // the stand-ins keep the hold's premises
  // protected frames: the core stand-in's stalls hit only frames that have not started, which
  // the hold makes up for, so they leave without a pause under any stall of the stand-ins
  bit check_protect_continuity = 1'b1;
  int unsigned stall_left = 0;
  bit ready = 1'b1;
  // frame being received
  bit busy = 1'b0;
  bit [7:0] got[$];
  longint unsigned beat_cycles[$];
  int unsigned bubbles = 0;
  longint unsigned bubble_first = 0;  // cycle of the first idle egress cycle inside the frame
  bit ready_low = 1'b0;  // tready was low during the frame
  longint unsigned first_valid_cycle = 0;
  bit first_valid_seen = 1'b0;
  // results
  int unsigned n_frames = 0;
  int unsigned n_continuity = 0;  // gap-free frames checked for continuity
  longint unsigned last_beat_cycle = 0;
  // latency statistics per direction and mode
  int unsigned lat_n[2][3];
  int unsigned lat_min[2][3];
  int unsigned lat_max[2][3];
  int unsigned icv_n = 0;
  int unsigned icv_max = 0;
  int unsigned icv_min = 1000;
  int unsigned icv_in_max = 0;

  function new(virtual jice_tb_inl_if vif_i);
    vif = vif_i;
    foreach (lat_n[d, m]) begin
      lat_n[d][m]   = 0;
      lat_min[d][m] = '1;
      lat_max[d][m] = 0;
    end
  endfunction

  function void reset();
    exp_q.delete();
    busy             = 1'b0;
    first_valid_seen = 1'b0;
    got.delete();
    beat_cycles.delete();
    stall_left = 0;
  endfunction

  function void stall(int unsigned cycles);
    stall_left = cycles;
  endfunction

  function void drive();
    if (stall_left != 0) begin
      stall_left--;
      ready = 1'b0;
    end else begin
      ready = jice_tb_inl_util::chance(pct_ready);
    end
    vif.m_tready = ready;
  endfunction

  function void sample ();
    longint unsigned now;
    now = jice_tb_inl_util::cycle;
    if (vif.m_tvalid && !busy && !first_valid_seen) begin
      first_valid_seen  = 1'b1;
      first_valid_cycle = now;
    end
    if (busy && ready && !vif.m_tvalid) begin
      if (bubbles == 0) bubble_first = now;
      bubbles++;
    end
    if (busy && !ready) ready_low = 1'b1;
    if (!(vif.m_tvalid && ready)) return;
    last_beat_cycle = now;
    if (!busy) begin
      busy = 1'b1;
      got.delete();
      beat_cycles.delete();
      bubbles   = 0;
      ready_low = !ready;
    end
    beat_cycles.push_back(now);
    if (!vif.m_tlast && !(&vif.m_tkeep)) begin
      jice_tb_inl_util::fail($sformatf("egress beat before tlast with tkeep %h", vif.m_tkeep));
    end
    if (!vif.m_tlast && vif.m_tuser != '0) begin
      jice_tb_inl_util::fail($sformatf("egress tuser %h before the last beat", vif.m_tuser));
    end
    for (int unsigned i = 0; i < DataBytes; i++) begin
      if (vif.m_tkeep[i]) begin
        if (i != 0 && !vif.m_tkeep[i-1]) begin
          jice_tb_inl_util::fail($sformatf("egress tkeep %h not contiguous", vif.m_tkeep));
        end
        got.push_back(vif.m_tdata[8*i+:8]);
      end
    end
    if (vif.m_tlast) begin
      finish_frame(vif.m_tuser, now);
      busy             = 1'b0;
      first_valid_seen = 1'b0;
    end
  endfunction

  function void finish_frame(es_word_t user, longint unsigned now);
    jice_tb_inl_frame f;
    es_word_t         exp;
    int unsigned      bad;
    n_frames++;
    if (exp_q.size() == 0) begin
      jice_tb_inl_util::fail("egress frame without an expected frame");
      return;
    end
    f = exp_q.pop_front();
    f.out_first_cycle = first_valid_cycle;
    f.out_last_cycle  = now;
    // the status word: the flags, the frame's direction and context from its sideband word
    exp.ctx   = f.sb.ctx;
    exp.dir   = f.sb.dir;
    exp.flags = f.expect_flags;
    if (user != exp) begin
      jice_tb_inl_util::fail($sformatf(
                             "%s: tuser ctx %0d dir %0d flags %b, expected %0d %0d %b",
                             f.describe(),
                             user.ctx,
                             user.dir,
                             user.flags,
                             exp.ctx,
                             exp.dir,
                             exp.flags
                             ));
    end
    if (got.size() != f.expect_bytes.size()) begin
      jice_tb_inl_util::fail(
        $sformatf(
        "%s: %0d egress bytes, expected %0d", f.describe(), got.size(), f.expect_bytes.size()));
    end else begin
      bad = 0;
      foreach (got[i]) begin
        if (got[i] != f.expect_bytes[i]) begin
          if (bad < 4) begin
            jice_tb_inl_util::fail(
              $sformatf(
              "%s: byte %0d is %02h, expected %02h", f.describe(), i, got[i], f.expect_bytes[i]));
          end
          bad++;
        end
      end
    end
    // Every frame the source sent without a pause of its own, also when the port stalled it;
    // with the iterative AES only frames the egress buffer holds whole (InlFrameBytes)
    if (f.in_gap_free && (check_continuity || (check_protect_continuity && !f.sb.dir)) &&
        (SpecAesUnrolled || f.ingress.size() <= SpecInlFrameBytes)) begin
      n_continuity++;
      if (bubbles != 0) begin
        jice_tb_inl_util::fail({
                               $sformatf(
                                 "%s: %0d idle egress cycles with tready high inside ",
                                 f.describe(),
                                 bubbles
                               ),
                               $sformatf("the frame, the first at cycle %0d; ", bubble_first),
                               $sformatf(
                                 "ingress cycles %0d..%0d, egress %0d..%0d",
                                 f.in_first_cycle,
                                 f.in_last_cycle,
                                 f.out_first_cycle,
                                 f.out_last_cycle
                               )
                               });
      end
    end
    measure(f);
  endfunction

  function void measure(jice_tb_inl_frame f);
    int unsigned lat;
    int unsigned d;
    int unsigned m;
    int unsigned n;
    int unsigned last_pay;
    int unsigned last_icv;
    if (f.measure) begin
      d   = f.sb.dir;
      m   = (f.sb.mode > 2) ? 2 : f.sb.mode;
      lat = int'(f.out_first_cycle - f.in_first_cycle);
      lat_n[d][m]++;
      if (lat < lat_min[d][m]) lat_min[d][m] = lat;
      if (lat > lat_max[d][m]) lat_max[d][m] = lat;
    end
    // ICV of a good protected frame: beat of the last payload byte -> beat of the last ICV byte
    if (f.sb.dir == 1'b0 && f.crypto && f.expect_flags == '0 && !ready_low) begin
      n        = f.ingress.size();
      last_pay = (n - 1) / DataBytes;
      last_icv = (n + SpecIcvBytes - 1) / DataBytes;
      if (last_icv < beat_cycles.size()) begin
        lat = int'(beat_cycles[last_icv] - beat_cycles[last_pay]);
        icv_n++;
        if (lat > icv_max) icv_max = lat;
        if (lat < icv_min) icv_min = lat;
        lat = int'(beat_cycles[last_icv] - f.in_last_cycle);
        if (f.measure && lat > icv_in_max) icv_in_max = lat;
      end
    end
  endfunction

  function bit idle();
    return exp_q.size() == 0;
  endfunction

endclass : jice_tb_inl_sink
