// top_inline_latency: the first-beat latency of every protected frame in back-to-back streams
// (requirements: at most 72 cycles from the first ingress beat to the first egress beat with
// AES-256; inline port specification, "Latency and priority": the bound holds for every frame
// of a back-to-back stream; integration guide, "Rate and stall contract of the ingress": the
// port holds tready low before a first beat rather than accept it past the bound). AES-256
// contexts with 32-bit PNs, the egress always ready, no look-aside job, INL_LA_SHARE 0, no
// install while a stream runs. Each stream is queued at once, so the source holds tvalid high
// from its first frame's first beat to its last frame's last beat (checked). For every protected
// frame the cycles from the cycle the port accepts its first beat (tvalid and tready) to its
// first egress beat must be at most 72; the scoreboard checks every frame's bytes and status.
//   (a) 30 frames of 21 to 40 bytes: DA, SA, SecTAG without SCI (AAD_LEN 20, SL = N - 20) and
//       data, INL_INTEGRITY or INL_CONF
//   (b) trains of 16 equal frames like (a), a train per length from 21 to 200 bytes and mode
//   (c) a validated 600-byte frame, then at once ten protected frames of 60 to 600 bytes
//   (d) random streams: protected frames of random length (AAD_LEN + 1 to 16,383 bytes), mode,
//       CONF_OFFSET and AAD_LEN 20 to 64; every other stream with validated frames mixed in
//       (some padded after the ICV); only the protected frames are held to the bound
// The worst latency of each stream is an INFO line (PERF inline_latency <worst> - INFO); at the
// end of the test one error line per stream with a frame over the bound (for (b), per mode, one
// for all its trains) names the frames over it and the worst one.
class jice_test_inline_latency extends jice_test_inline_base;

  localparam int unsigned BoundCycles = 72;
  localparam int unsigned IcvBytes = 16;
  localparam int unsigned MaxFrameBytes = 16383;
  localparam int unsigned TrainFrames = 16;
  localparam int unsigned RandomStreams = 8;
  localparam int unsigned RandomFrames = 48;

  bit [7:0] ctx_tx;  // protected frames
  bit [7:0] ctx_rx;  // validated frames
  jice_inl_frame stream_q[$];  // the frames of the stream being queued
  longint unsigned worst_all;
  int unsigned n_protected;  // protected frames measured
  int unsigned n_over;  // of them, over the bound
  string over_streams[$];  // streams with a frame over the bound
  longint unsigned stalls0;  // egress stall cycles of the sink at the stream's start

  function new(jice_env env);
    super.new("top_inline_latency", env);
    max_cycles  = 4_000_000;
    ctx_tx      = 8'd1;
    ctx_rx      = 8'd2;
    worst_all   = 0;
    n_protected = 0;
    n_over      = 0;
  endfunction

  virtual task body();
    bring_up(1, 4);
    env.snk.set_ready_always();
    env.src.gap_pct = 0;
    env.apb.write(jice_regmap_pkg::RegInlLaShare, 32'd0);
    setup_sa(ctx_tx, KEY_256, 32'd0, 32'd1);
    setup_sa(ctx_rx, KEY_256, 32'd0, 32'd1);
    repeat (200) @(posedge env.rst_vif.clk);
    streams_a();
    streams_b();
    streams_c();
    streams_d();
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d frames, %0d protected frames measured, %0d over %0d cycles",
                          name,
                          n_frames,
                          n_protected,
                          n_over,
                          BoundCycles
                          ));
    $display("PERF inline_latency_first_beat_worst %0d - INFO (%s, bound %0d)", worst_all,
             "cycles, AES-256 protect, worst over every stream of top_inline_latency", BoundCycles);
    if (n_protected == 0)
      jice_env_report::error($sformatf("%s: no protected frame measured", name));
    foreach (over_streams[i]) begin
      jice_env_report::error(
        $sformatf("%s: first-beat latency over %0d cycles: %s", name, BoundCycles, over_streams[i]
        ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------------
  // A protected frame of n bytes (DA, SA, SecTAG, header bytes up to aad, data)
  function jice_inl_frame tx(bit [1:0] mode, int unsigned ofs, int unsigned aad, int unsigned n);
    return protect_frame(ctx_tx, mode, ofs, aad, n - aad);
  endfunction

  // A validated frame of n bytes with its ICV (at the context's next receive PN), then pad
  // bytes after the ICV
  function jice_inl_frame rx(bit [1:0] mode, int unsigned ofs, int unsigned aad, int unsigned n,
                             int unsigned pad = 0);
    jice_inl_frame f;
    f = validate_frame(ctx_rx, mode, ofs, aad, n - aad - IcvBytes,
                       32'(env.inl_model.rx_next_pn[ctx_rx]));
    for (int unsigned i = 0; i < pad; i++) f.ingress.push_back(8'($urandom()));
    return f;
  endfunction

  static function bit [1:0] int_or_conf();
    return ($urandom_range(1) == 0) ? jice_ref_inline::ModeIntegrity : jice_ref_inline::ModeConf;
  endfunction

  static function string mode_name(bit [1:0] mode);
    case (mode)
      jice_ref_inline::ModeIntegrity: return "INL_INTEGRITY";
      jice_ref_inline::ModeConf: return "INL_CONF";
      default: return "INL_CONF_OFS";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------------------------
  // Start a stream on an empty port
  task stream_start();
    env.wait_frames();
    repeat (16) @(posedge env.rst_vif.clk);
    stream_q.delete();
    env.inl_sb.perf.delete();
    env.inl_sb.keep_perf = 1'b1;
    stalls0 = env.snk.stall_cycles;
  endtask

  // Queue a frame of the stream (predicted now, in ingress order; it must leave good)
  function void stream_add(jice_inl_frame f);
    send(f, 0);
    stream_q.push_back(f);
  endfunction

  // Wait until the stream has left and check it: the egress ready throughout, every frame
  // measured, offered back to back, every protected frame within the bound. worst: the
  // stream's worst protected latency, over: its protected frames over the bound; with report
  // set such a stream is listed for the error at the end of the test (else the caller lists it).
  task stream_end(string what, output longint unsigned worst, output int unsigned over,
                  input bit report = 1'b1);
    int unsigned     prot;
    jice_inl_frame   worst_f;
    longint unsigned offered;
    env.wait_frames();
    env.inl_sb.keep_perf = 1'b0;
    if (env.snk.stall_cycles != stalls0) begin
      jice_env_report::error(
        $sformatf("%s: %0d cycles of egress tready low", what, env.snk.stall_cycles - stalls0));
    end
    worst   = 0;
    worst_f = null;
    over    = 0;
    prot    = 0;
    if (env.inl_sb.perf.size() != stream_q.size()) begin
      jice_env_report::error(
        $sformatf("%s: %0d of %0d frames measured", what, env.inl_sb.perf.size(), stream_q.size()));
      return;
    end
    foreach (stream_q[i]) begin
      jice_inl_frame f;
      longint unsigned lat;
      f = stream_q[i];
      if (env.inl_sb.perf[i].id != f.id) begin
        jice_env_report::error($sformatf(
                               "%s: measurement %0d is of frame #%0d, expected %s",
                               what,
                               i,
                               env.inl_sb.perf[i].id,
                               f.sprint()
                               ));
        return;
      end
      // back to back: the first beat offered in the cycle after the last beat of the frame
      // before, no idle cycle of the source inside a frame
      offered = f.in_first - f.in_first_wait;
      if ((i != 0 && offered != stream_q[i-1].in_last + 1) || f.src_gaps != 0) begin
        jice_env_report::error($sformatf(
                               "%s: %s not offered back to back (first beat offered at %0d, %s)",
                               what,
                               f.sprint(),
                               offered,
                               $sformatf(
                                 "last beat before it taken at %0d",
                                 (i != 0) ? stream_q[i-1].in_last : 0
                               )
                               ));
      end
      if (f.sb.dir != jice_ref_inline::DirProtect) continue;
      lat = env.inl_sb.perf[i].first_latency;
      prot++;
      if (env.inl_sb.perf[i].out_beats == 0) begin
        jice_env_report::error($sformatf("%s: %s left no egress beat", what, f.sprint()));
      end
      if (lat > BoundCycles) begin
        over++;
        jice_env_report::debug($sformatf("%s: %s latency %0d", what, f.sprint(), lat));
      end
      if (worst_f == null || lat > worst) begin
        worst   = lat;
        worst_f = f;
      end
    end
    n_protected += prot;
    n_over += over;
    if (worst > worst_all) worst_all = worst;
    if (prot == 0) begin
      jice_env_report::error($sformatf("%s: no protected frame measured", what));
      return;
    end
    $display("PERF inline_latency %0d - INFO (%s: worst first-beat latency of %0d %s, %s)", worst,
             what, prot, "protected frames", $sformatf("%0d over %0d cycles, worst %s", over,
                                                       BoundCycles, worst_f.sprint()));
    if (over != 0 && report) begin
      over_streams.push_back($sformatf(
                             "%s, %0d of %0d protected frames, worst %0d cycles (%s)",
                             what,
                             over,
                             prot,
                             worst,
                             worst_f.sprint()
                             ));
    end
  endtask

  // (a) 30 frames of 21 to 40 bytes, every length, integrity or confidentiality at random
  task streams_a();
    longint unsigned worst;
    int unsigned     over;
    stream_start();
    for (int unsigned i = 0; i < 30; i++) stream_add(tx(int_or_conf(), 0, 20, 21 + (7 * i) % 20));
    stream_end("stream (a), 30 frames of 21 to 40 bytes, AAD_LEN 20", worst, over);
  endtask

  // Rising lengths as a list of ranges ("21..48, 50")
  static function string ranges(int unsigned lens[$]);
    string s;
    int unsigned i;
    s = "";
    i = 0;
    while (i < lens.size()) begin
      int unsigned j;
      j = i;
      while (j + 1 < lens.size() && lens[j+1] == lens[j] + 1) j++;
      if (s != "") s = {s, ", "};
      if (j == i) s = {s, $sformatf("%0d", lens[i])};
      else s = {s, $sformatf("%0d..%0d", lens[i], lens[j])};
      i = j + 1;
    end
    return s;
  endfunction

  // (b) trains of 16 equal frames, one per length 21 to 200 and mode; one error at the end of
  // the test lists, per mode, the lengths of the trains with a frame over the bound
  task streams_b();
    longint unsigned worst;
    int unsigned     over;
    bit        [1:0] modes[2] = '{jice_ref_inline::ModeIntegrity, jice_ref_inline::ModeConf};
    foreach (modes[m]) begin
      int unsigned     lens_over[$];
      longint unsigned worst_m;
      longint unsigned worst_lo;  // worst latency of the trains over the bound, their least
      int unsigned     frames_over;
      worst_m     = 0;
      worst_lo    = 0;
      frames_over = 0;
      for (int unsigned n = 21; n <= 200; n++) begin
        stream_start();
        for (int unsigned i = 0; i < TrainFrames; i++) stream_add(tx(modes[m], 0, 20, n));
        stream_end($sformatf(
                   "stream (b), train of %0d %0d-byte %s frames, AAD_LEN 20",
                   TrainFrames,
                   n,
                   mode_name(
                     modes[m]
                   )
                   ), worst, over, 1'b0);
        if (over != 0) begin
          if (lens_over.size() == 0 || worst < worst_lo) worst_lo = worst;
          lens_over.push_back(n);
          frames_over += over;
        end
        if (worst > worst_m) worst_m = worst;
      end
      $display("PERF inline_latency %0d - INFO (stream (b), %s: %0d trains of %0d %s, %s)",
               worst_m, mode_name(modes[m]), 180, TrainFrames, "frames, 21 to 200 bytes",
               $sformatf("worst first-beat latency; %0d trains over %0d", lens_over.size(),
                         BoundCycles));
      if (lens_over.size() != 0) begin
        over_streams.push_back($sformatf(
                               "stream (b), %s trains of %0d bytes (%0d of 180 trains, %s)",
                               mode_name(
                                 modes[m]
                               ),
                               ranges(
                                 lens_over
                               ),
                               lens_over.size(),
                               $sformatf(
                                 "%0d frames, worst of a train %0d to %0d cycles",
                                 frames_over,
                                 worst_lo,
                                 worst_m
                               )
                               ));
      end
    end
  endtask

  // (c) a validated 600-byte frame, then at once ten protected frames of 60 to 600 bytes:
  // lengths rising, falling and twice at random; modes and the validated frame's shape vary
  task streams_c();
    longint unsigned worst;
    int unsigned     over;
    for (int unsigned v = 0; v < 4; v++) begin
      bit [1:0] vmode;
      vmode = (v % 2 == 0) ? jice_ref_inline::ModeConf : jice_ref_inline::ModeIntegrity;
      stream_start();
      stream_add(rx(vmode, 0, (v < 2) ? 20 : 28, 600));
      for (int unsigned i = 0; i < 10; i++) begin
        int unsigned n;
        case (v)
          0: n = 60 + 60 * i;
          1: n = 600 - 60 * i;
          default: n = $urandom_range(600, 60);
        endcase
        stream_add(tx(int_or_conf(), 0, 20, n));
      end
      stream_end($sformatf(
                 "stream (c) %0d, a validated 600-byte %s frame, %s",
                 v,
                 mode_name(
                   vmode
                 ),
                 "then ten protected frames of 60 to 600 bytes"
                 ), worst, over);
    end
  endtask

  // A frame length of a random stream: mostly short (the frames that load the intake most)
  static function int unsigned rand_frame_len(int unsigned least);
    int unsigned p;
    p = $urandom_range(99);
    if (p < 45) return $urandom_range(least + 64, least);
    if (p < 75) return $urandom_range(256, least);
    if (p < 95) return $urandom_range(1514, least);
    return $urandom_range(MaxFrameBytes, least);
  endfunction

  // (d) random streams; odd streams mix in validated frames (a third of the frames)
  task streams_d();
    longint unsigned worst;
    int unsigned     over;
    for (int unsigned s = 0; s < RandomStreams; s++) begin
      int unsigned n_rx;
      n_rx = 0;
      stream_start();
      for (int unsigned i = 0; i < RandomFrames; i++) begin
        bit   [1:0] mode;
        int unsigned ofs;
        int unsigned aad;
        int unsigned least;
        mode  = 2'($urandom_range(2));
        ofs   = (mode == jice_ref_inline::ModeConfOfs) ? $urandom_range(127) : 0;
        aad   = $urandom_range(64, 20);
        // a protected frame whose SecTAG ends at AAD_LEN needs data (SL 1..47), so does any
        // validated frame (its SL must fit)
        least = aad + 1;
        if (s % 2 == 1 && $urandom_range(2) == 0) begin
          int unsigned n;
          int unsigned pad;
          int unsigned tag_end;
          n       = rand_frame_len(least + IcvBytes);
          tag_end = (aad >= 28) ? 28 : 20;
          // padding after the ICV (SL nonzero) on one validated frame in three
          pad     = 0;
          if (n - IcvBytes - tag_end < 48 && $urandom_range(2) == 0) pad = $urandom_range(44, 1);
          stream_add(rx(mode, ofs, aad, n, pad));
          n_rx++;
        end else begin
          stream_add(tx(mode, ofs, aad, rand_frame_len(least)));
        end
      end
      stream_end($sformatf(
                 "stream (d) %0d, %0d random frames, %0d of them validated", s, RandomFrames, n_rx),
                 worst, over);
    end
  endtask

endclass : jice_test_inline_latency
