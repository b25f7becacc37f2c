// Top-level environment of jice_top: builds the agents, the memory, the reference model, the
// software driver, the scoreboards and the coverage, and offers the key-load operations that keep
// the scoreboards' key states in step with the engine. The inline stream port has a source and a
// sink agent, the inline reference model (jice_ref_inline) and its scoreboard; send_frame()
// predicts a frame and queues it at the source in one step, so the model sees the frames in
// ingress order. Installs and zeroizes of a context that inline frames use are made while no
// frame of it is in the port (sa_busy keeps the frame generators off it meanwhile), so every
// frame has one predicted outcome.
//
// Memory map of the testbench: descriptor and completion rings in one arena, job buffers in
// another, both above 4 GiB so that the high halves of the ring base registers and of every
// pointer are exercised.
class jice_env;

  localparam longint unsigned RingArena = 64'h0000_0012_3400_0000;
  localparam longint unsigned RingArenaLen = 64'h0000_0000_0100_0000;
  localparam longint unsigned BufArena = 64'h0000_7a00_0000_0000;
  localparam longint unsigned BufArenaLen = 64'h0000_0000_0400_0000;

  virtual jice_rst_if rst_vif;
  virtual jice_apb_if apb_vif;
  virtual jice_axi_if axi_vif;
  virtual jice_kl_if kl_vif;
  virtual jice_axis_src_if #(SpecDataWidth, SidebandWidth) ingress_vif;
  virtual jice_axis_snk_if #(SpecDataWidth, EgressStatusWidth) egress_vif;
  virtual jice_inl_probe_if probe_vif;
  virtual jice_cov_probe_if cov_vif;

  jice_ref_cfg cfg;
  jice_ref_ctx_table ctxs;
  jice_axi_mem mem;
  jice_mem_alloc ring_alloc;
  jice_mem_alloc alloc;
  jice_axi_slave slv;
  jice_apb_master apb;
  jice_kl_driver kl;
  jice_coverage cov;
  jice_event_coverage ev_cov;  // design-event cover points (probe of the RTL)
  jice_scoreboard sb;
  jice_sw sw;
  // inline stream port
  jice_ref_inline inl_model;
  jice_inl_coverage inl_cov;
  jice_inl_scoreboard inl_sb;
  jice_axis_src_agent src;
  jice_axis_snk_agent snk;
  bit sa_busy[SpecNumContexts];
  bit sa_all_busy;
  int unsigned frame_ids;
  longint unsigned key_serial[int unsigned];
  // Posted jobs the scoreboard is told never to see completed: those in flight at a reset and
  // any a test declares dropped. The end of test requires checked = posted - jobs_declared_dropped.
  int unsigned jobs_declared_dropped;

  function new(virtual jice_rst_if rst_vif, virtual jice_apb_if apb_vif,
               virtual jice_axi_if axi_vif, virtual jice_kl_if kl_vif,
               virtual jice_axis_src_if #(SpecDataWidth, SidebandWidth) ingress_vif,
               virtual jice_axis_snk_if #(SpecDataWidth, EgressStatusWidth) egress_vif,
               virtual jice_inl_probe_if probe_vif, virtual jice_cov_probe_if cov_vif);
    this.rst_vif     = rst_vif;
    this.apb_vif     = apb_vif;
    this.axi_vif     = axi_vif;
    this.kl_vif      = kl_vif;
    this.ingress_vif = ingress_vif;
    this.egress_vif  = egress_vif;
    this.probe_vif   = probe_vif;
    this.cov_vif     = cov_vif;
    cfg        = new();
    ctxs       = new(cfg);
    mem        = new(8'h00);
    ring_alloc = new(mem, RingArena, RingArenaLen);
    alloc      = new(mem, BufArena, BufArenaLen);
    slv        = new(axi_vif, mem);
    apb        = new(apb_vif);
    kl         = new(kl_vif);
    cov        = new();
    ev_cov     = new(cov_vif);
    sb         = new(cfg, mem, slv, alloc, ctxs, cov);
    cov.slv    = slv;
    sw         = new(apb, apb_vif, mem, ring_alloc, sb);
    inl_model  = new(cfg);
    inl_cov    = new();
    inl_sb     = new(inl_model, inl_cov);
    src        = new(ingress_vif);
    snk        = new(egress_vif, inl_sb);
    foreach (sa_busy[c]) sa_busy[c] = 1'b0;
    sa_all_busy = 1'b0;
    frame_ids   = 0;
    jobs_declared_dropped = 0;
  endfunction

  // Drive every input idle and start the agents (before reset is released)
  task start();
    apb.init();
    kl.init();
    kl.run();
    slv.run();
    src.run();
    snk.run();
    fork
      ev_cov.run();
    join_none
    fork
      forever begin
        @(probe_vif.cb);
        if (probe_vif.cb.rst_n && probe_vif.cb.j0_mid) inl_cov.sample_mid_job();
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------------------------
  // Inline frames
  // ---------------------------------------------------------------------------------------------
  // Predict a frame with the inline model and queue it at the source
  function void send_frame(jice_inl_frame f);
    f.id = frame_ids++;
    inl_sb.predict(f);
    src.send(f);
  endfunction

  // Wait until every inline frame queued so far has left the egress (watchdog: max_cycles)
  task wait_frames(longint unsigned max_cycles = 2_000_000);
    longint unsigned n;
    n = 0;
    while (inl_sb.outstanding() != 0) begin
      @(posedge rst_vif.clk);
      if (++n > max_cycles) begin
        jice_env_report::error(
          $sformatf(
          "inline: %0d frames still in the port after %0d cycles", inl_sb.outstanding(), max_cycles
          ));
        break;
      end
    end
  endtask

  // Wait until no inline frame of ctx is queued or in the port
  task wait_frames_ctx(bit [7:0] ctx, longint unsigned max_cycles = 2_000_000);
    longint unsigned n;
    n = 0;
    while (inl_sb.outstanding_ctx(
      ctx
    ) != 0) begin
      @(posedge rst_vif.clk);
      if (++n > max_cycles) begin
        jice_env_report::error($sformatf("inline: frames of context %0d still in the port", ctx));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------------------------
  // Assert both resets (asynchronously), hold them for a few cycles of the slower clock and
  // release them; every agent drops what it had in flight.
  task reset(int unsigned hold_apb_cycles = 8);
    rst_vif.rst_n     = 1'b0;
    rst_vif.apb_rst_n = 1'b0;
    src.abort();
    snk.flush();
    repeat (hold_apb_cycles) @(posedge rst_vif.apb_clk);
    jobs_declared_dropped += sb.outstanding();
    sb.drop_all();
    inl_sb.drop_all();
    inl_model.reset();
    foreach (sa_busy[c]) sa_busy[c] = 1'b0;
    sa_all_busy = 1'b0;
    sw.forget_queues();
    slv.clear_log();
    ctxs.zero_all();
    @(posedge rst_vif.clk);
    rst_vif.rst_n = 1'b1;
    @(posedge rst_vif.apb_clk);
    rst_vif.apb_rst_n = 1'b1;
    repeat (10) @(posedge rst_vif.apb_clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Key-load operations (the scoreboard learns the new state before the request goes out)
  // ---------------------------------------------------------------------------------------------
  // sa: the security-association fields of an install (SCI, replay window, initial PN, policy).
  // The scoreboard records the operation while the port's request lock is held, so that its key
  // versions follow the request order even when several threads use the port.
  task key_op(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size, bit [255:0] key,
              output jice_kl_status_e status, input jice_sa_t sa = jice_sa_default());
    int unsigned ticket;
    key_op_send(op, ctx, size, key, ticket, sa);
    key_op_wait(op, ctx, size, key, ticket, status, sa);
  endtask

  // The scoreboard's form of a usage policy (the field names of the programming model)
  static function jice_ref_spec::policy_t model_policy(jice_policy_t p);
    jice_ref_spec::policy_t m;
    m.queues          = p.queues;
    m.gmac_only       = p.gmac_only;
    m.allow_inline    = p.allow_inline;
    m.allow_lookaside = p.allow_lookaside;
    m.allow_decrypt   = p.allow_decrypt;
    m.allow_encrypt   = p.allow_encrypt;
    return m;
  endfunction

  // Expected status of a request, from a copy of the context table
  function jice_kl_status_e key_op_status(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size,
                                          bit [255:0] key);
    jice_ref_ctx_table probe;
    probe = new(cfg);
    probe.installed = ctxs.installed;
    probe.key_size  = ctxs.key_size;
    probe.key       = ctxs.key;
    return probe.request(op, ctx, size, key);
  endfunction

  // First half of key_op: the request is offered and taken (it may then wait in the port behind
  // an operation in progress); ticket names it for key_op_wait
  task key_op_send(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size, bit [255:0] key,
                   output int unsigned ticket, input jice_sa_t sa = jice_sa_default());
    jice_kl_status_e exp;
    jice_key_state_t s;
    longint unsigned sn;
    exp = key_op_status(op, ctx, size, key);
    s.installed = (op == KL_INSTALL);
    s.key_size  = (op == KL_INSTALL) ? size : KEY_128;
    s.key       = (op == KL_INSTALL) ? key : '0;
    s.modes     = (op == KL_INSTALL) ? sa.modes : jice_ref_spec::UseGcmOnly;
    kl.lock.get(1);
    sn = 0;
    // the PN operations change no key: the scoreboard and the inline model do not follow them
    // here (a test applies their effect to the inline model itself)
    if (exp == KLR_OK && op < KL_SET_TX_PN) begin
      sn = sb.key_op_begin(op, ctx, s, (op == KL_INSTALL) ? model_policy(sa.policy) : '0);
    end
    // the driver sends its install fields with the request
    kl.xpn           = sa.xpn;
    kl.sci           = sa.sci;
    kl.ssci          = sa.ssci;
    kl.salt          = sa.salt;
    kl.replay_window = sa.replay_window;
    kl.next_pn       = sa.next_pn;
    kl.policy        = sa.policy;
    kl.policy.allow_cmac = sa.modes.allow_cmac;  // POLICY bits 14:13 from the modes
    kl.policy.deny_gcm   = sa.modes.deny_gcm;
    kl.send_locked(op, ctx, size, key, exp, ticket);
    key_serial[ticket] = sn;
    kl.lock.put(1);
  endtask

  // Second half of key_op: the response, then the scoreboards learn the new state
  task key_op_wait(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size, bit [255:0] key,
                   int unsigned ticket, output jice_kl_status_e status,
                   input jice_sa_t sa = jice_sa_default());
    longint unsigned sn;
    kl.wait_rsp(ticket, status);
    sn = key_serial[ticket];
    key_serial.delete(ticket);
    if (sn == 0) return;
    sb.key_op_end(sn);
    if (op == KL_ZERO_ALL) begin
      for (int unsigned c = 0; c < SpecNumContexts; c++) inl_model.zeroize(8'(c));
    end else if (op == KL_INSTALL) begin
      jice_ref_inline::policy_t ip;
      ip = jice_sa_inline_policy(sa.policy);
      if (sa.modes.deny_gcm) ip.allow_inline = 1'b0;  // a CMAC-only (or no-mode) key
      inl_model.install(ctx, size, key, sa.sci, ip, sa.replay_window, sa.next_pn, sa.xpn, sa.ssci,
                        sa.salt);
    end else begin
      inl_model.zeroize(ctx);
    end
  endtask

  // Install with the security-association fields of an inline context
  task install_sa(bit [7:0] ctx, jice_key_size_e size, bit [255:0] key, jice_sa_t sa);
    jice_kl_status_e st;
    key_op(KL_INSTALL, ctx, size, key, st, sa);
  endtask

  // Install, zeroize one or zeroize all on a context that inline frames use: the frame
  // generators keep off it (sa_busy, sa_all_busy) and the operation starts when none of its
  // frames is left in the port, so the model changes between two frames of the context
  task inline_key_op(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size, bit [255:0] key,
                     jice_sa_t sa = jice_sa_default());
    jice_kl_status_e st;
    if (op == KL_ZERO_ALL) begin
      sa_all_busy = 1'b1;
      wait_frames();
    end else begin
      sa_busy[ctx] = 1'b1;
      wait_frames_ctx(ctx);
    end
    key_op(op, ctx, size, key, st, sa);
    if (op == KL_ZERO_ALL) sa_all_busy = 1'b0;
    else sa_busy[ctx] = 1'b0;
  endtask

  // The frame generators may use ctx now
  function bit ctx_free(bit [7:0] ctx);
    return !sa_all_busy && !sa_busy[ctx];
  endfunction

  task install(bit [7:0] ctx, jice_key_size_e size, bit [255:0] key);
    jice_kl_status_e st;
    key_op(KL_INSTALL, ctx, size, key, st);
  endtask

  // A random key of the given size, in the block-order key field
  static function bit [255:0] rand_key(jice_key_size_e size);
    bit [255:0] k;
    for (int unsigned i = 0; i < 8; i++) k[32*i+:32] = $urandom();
    case (size)
      KEY_128: k[127:0] = '0;
      KEY_192: k[63:0] = '0;
      default: ;
    endcase
    return k;
  endfunction

  // A key size built in this configuration, at random
  static function jice_key_size_e rand_key_size();
    jice_key_size_e sizes[$];
    if (SpecAesKeySizes[0]) sizes.push_back(KEY_128);
    if (SpecAesKeySizes[1]) sizes.push_back(KEY_192);
    if (SpecAesKeySizes[2]) sizes.push_back(KEY_256);
    return sizes[$urandom_range(sizes.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function void report();
    string msg;
    sb.report();
    cov.report();
    ev_cov.report();
    inl_sb.report();
    inl_cov.report();
    msg = $sformatf("inline port: %0d frames and %0d beats in, %0d frames and %0d beats out",
                    src.frames_sent, src.beats_sent, snk.frames, snk.beats);
    msg = {msg, $sformatf(", %0d egress stall cycles (%0d long stalls)", snk.stall_cycles,
                          snk.long_stalls)};
    jice_env_report::info(msg);
    msg = $sformatf("bus: %0d read bursts, %0d read beats, %0d write bursts, %0d write beats",
                    slv.rd_bursts, slv.rd_beats, slv.wr_bursts, slv.wr_beats);
    msg = {msg, $sformatf(", %0d APB transfers, %0d key-load requests", apb.transfers,
                          kl.requests)};
    jice_env_report::info(msg);
    if (mem.stray_writes != 0) begin
      jice_env_report::error($sformatf("%0d bytes written outside every buffer", mem.stray_writes));
    end
    // A test that posted jobs must have had them checked: none checked means the completions
    // never reached the scoreboard, and any other shortfall is a job that escaped its check.
    if (sb.posted != 0 && sb.checked == 0) begin
      msg = $sformatf("scoreboard: none of the %0d jobs posted was checked", sb.posted);
      jice_env_report::error(msg);
    end
    if (sb.checked + jobs_declared_dropped != sb.posted) begin
      jice_env_report::error($sformatf(
                             "scoreboard checked %0d jobs, expected %0d (%0d posted, %0d dropped)",
                             sb.checked,
                             sb.posted - jobs_declared_dropped,
                             sb.posted,
                             jobs_declared_dropped
                             ));
    end
  endfunction

endclass : jice_env
