// top_inline_install: key installs while short inline frames saturate the crypto core's input
// (zonal-gateway). Protected frames of 64 bytes (20 bytes of AAD, 44 of text: J0, two AAD
// blocks, three text blocks and LEN, seven items for four beats) are queued back to back, so
// the inline port offers an item in every cycle; while they stream, contexts that no frame uses
// are installed through the key-load port. Each response must come within the install-under-
// traffic bound of the context store specification ("Cycles from request to response"): the
// idle figure LA + ceil(log2 q) LM + q + 7, plus the rest of one frame for the lent AES slot
// (F - 1 cycles, F the items of a frame) and, for each of the q - 1 lent multiplies, q frames
// (the cycles up to the q-th one without an inline block at GHASH, one J0 per frame), plus the
// write's wait of up to 2 cycles for an empty C stage of the PN pipeline. The test
// fails when the inline items did not take at least 80 % of the core's input cycles during an
// install (the case the bound is about was not reached), and every frame is checked by the
// inline scoreboard, so the slots lent to the installs cost the frames nothing but time.
class jice_test_inline_install extends jice_test_inline_base;

  localparam int unsigned AadBytes = 20;
  localparam int unsigned UserBytes = 44;
  localparam int unsigned FrameItems = 1 + (AadBytes + 15) / 16 + (UserBytes + 15) / 16 + 1;
  localparam int unsigned FramesPerRound = 160;
  localparam int unsigned Installs = 8;
  // Idle install (context store specification): LA = 4 Nr of the largest key size, LM = L + 2
  localparam int unsigned AesMaxRounds = SpecAesKeySizes[2] ? 14 : (SpecAesKeySizes[1] ? 12 : 10);
  localparam int unsigned IdleInstallCycles = 4 * AesMaxRounds + $clog2(
    SpecGhashLanes
  ) * (SpecGhashMulStages + 2) + SpecGhashLanes + 7;
  localparam int unsigned LentAesWait = FrameItems - 1;
  localparam int unsigned LentMulWait = SpecGhashLanes * FrameItems;
  localparam int unsigned PrepWait = 2;
  localparam int unsigned BoundCycles = IdleInstallCycles + LentAesWait +
      (SpecGhashLanes - 1) * LentMulWait + PrepWait;
  localparam int unsigned MinBusyPct = 80;

  function new(jice_env env);
    super.new("top_inline_install", env);
    max_cycles = 1_000_000;
  endfunction

  virtual task body();
    longint unsigned worst;
    bring_up(1, 4);
    setup_sa(8'd1, KEY_256);
    worst = 0;
    for (int unsigned i = 0; i < Installs; i++) begin
      longint unsigned lat;
      install_under_frames(8'(16 + i), lat);
      if (lat > worst) worst = lat;
      env.wait_frames();
    end
    jice_env_report::info($sformatf(
                          "PERF inline_install_worst_cycles %0d - INFO (bound %0d, idle %0d)",
                          worst,
                          BoundCycles,
                          IdleInstallCycles
                          ));
    finish_inline(name);
  endtask

  // Queue a burst of frames, install ctx once they stream, check the response time
  task install_under_frames(bit [7:0] ctx, output longint unsigned lat);
    jice_key_size_e  ks;
    bit [255:0]      key;
    jice_kl_status_e st;
    int unsigned     ticket;
    longint unsigned inl0;
    longint unsigned c0;
    longint unsigned busy_pct;
    for (int unsigned f = 0; f < FramesPerRound; f++) begin
      send(protect_frame(8'd1, jice_ref_inline::ModeConf, 0, AadBytes, UserBytes));
    end
    // let the stream fill the core's input
    repeat (40 + $urandom_range(FrameItems)) @(posedge env.rst_vif.clk);
    ks   = jice_env::rand_key_size();
    inl0 = env.probe_vif.cb.inl_cycles;
    c0   = env.axi_vif.cycle;
    key  = jice_env::rand_key(ks);
    env.key_op_send(KL_INSTALL, ctx, ks, key, ticket);
    env.key_op_wait(KL_INSTALL, ctx, ks, key, ticket, st);
    lat = env.kl.rsp_cycle[ticket] - env.kl.take_cycle[ticket];
    busy_pct = (100 * (env.probe_vif.cb.inl_cycles - inl0)) / (env.axi_vif.cycle - c0);
    jice_env_report::info($sformatf(
                          "%s: install of context %0d: %0d cycles (bound %0d), inline items %0d %%",
                          name,
                          ctx,
                          lat,
                          BoundCycles,
                          busy_pct
                          ));
    if (st != KLR_OK) jice_env_report::error($sformatf("%s: install status %s", name, st.name()));
    if (lat > BoundCycles) begin
      jice_env_report::error(
        $sformatf(
        "%s: install under inline traffic took %0d cycles, bound %0d", name, lat, BoundCycles));
    end
    if (busy_pct < MinBusyPct) begin
      jice_env_report::error(
        $sformatf("%s: inline items took only %0d %% of the core's input cycles", name, busy_pct));
    end
  endtask

endclass : jice_test_inline_install
