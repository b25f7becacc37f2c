// Top-level environment of jice_top: builds the agents, the memory, the reference model, the
// software driver, the scoreboard and the coverage, and offers the key-load operations that keep
// the scoreboard's key states in step with the engine.
//
// Memory map of the testbench: descriptor and completion rings in one arena, job buffers in
// another, both above 4 GiB so that the high halves of the ring base registers and of every
// pointer are exercised.
class jice_env;

  localparam longint unsigned RingArena = 64'h0000_0012_3400_0000;
  localparam longint unsigned RingArenaLen = 64'h0000_0000_0100_0000;
  localparam longint unsigned BufArena = 64'h0000_7a00_0000_0000;
  localparam longint unsigned BufArenaLen = 64'h0000_0000_0400_0000;

  virtual jice_rst_if                                      rst_vif;
  virtual jice_apb_if                                      apb_vif;
  virtual jice_axi_if                                      axi_vif;
  virtual jice_kl_if                                       kl_vif;
  virtual jice_axis_src_if #(DataWidth, SidebandWidth)     ingress_vif;
  virtual jice_axis_snk_if #(DataWidth, EgressStatusWidth) egress_vif;

  jice_ref_cfg                                             cfg;
  jice_ref_ctx_table                                       ctxs;
  jice_axi_mem                                             mem;
  jice_mem_alloc                                           ring_alloc;
  jice_mem_alloc                                           alloc;
  jice_axi_slave                                           slv;
  jice_apb_master                                          apb;
  jice_kl_driver                                           kl;
  jice_axis_idle_agent                                     axis;
  jice_coverage                                            cov;
  jice_scoreboard                                          sb;
  jice_sw                                                  sw;

  function new(virtual jice_rst_if rst_vif, virtual jice_apb_if apb_vif,
               virtual jice_axi_if axi_vif, virtual jice_kl_if kl_vif,
               virtual jice_axis_src_if #(DataWidth, SidebandWidth) ingress_vif,
               virtual jice_axis_snk_if #(DataWidth, EgressStatusWidth) egress_vif);
    this.rst_vif     = rst_vif;
    this.apb_vif     = apb_vif;
    this.axi_vif     = axi_vif;
    this.kl_vif      = kl_vif;
    this.ingress_vif = ingress_vif;
    this.egress_vif  = egress_vif;
    cfg        = new();
    ctxs       = new(cfg);
    mem        = new(8'h00);
    ring_alloc = new(mem, RingArena, RingArenaLen);
    alloc      = new(mem, BufArena, BufArenaLen);
    slv        = new(axi_vif, mem);
    apb        = new(apb_vif);
    kl         = new(kl_vif);
    axis       = new(ingress_vif, egress_vif);
    cov        = new();
    sb         = new(cfg, mem, slv, alloc, ctxs, cov);
    sw         = new(apb, apb_vif, mem, ring_alloc, sb);
  endfunction

  // Drive every input idle and start the agents (before reset is released)
  task start();
    apb.init();
    kl.init();
    slv.run();
    axis.run();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------------------------
  // Assert both resets (asynchronously), hold them for a few cycles of the slower clock and
  // release them; every agent drops what it had in flight.
  task reset(int unsigned hold_apb_cycles = 8);
    rst_vif.rst_n     = 1'b0;
    rst_vif.apb_rst_n = 1'b0;
    repeat (hold_apb_cycles) @(posedge rst_vif.apb_clk);
    sb.drop_all();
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
  task key_op(jice_kl_op_e op, bit [7:0] ctx, jice_key_size_e size, bit [255:0] key,
              output jice_kl_status_e status);
    jice_ref_ctx_table probe;
    jice_kl_status_e   exp;
    jice_key_state_t   s;
    // expected status from a copy of the context table
    probe = new(cfg);
    probe.installed = ctxs.installed;
    probe.key_size  = ctxs.key_size;
    probe.key       = ctxs.key;
    exp = probe.request(op, ctx, size, key);
    if (exp == KLR_OK) begin
      if (op == KL_ZERO_ALL) begin
        s.installed = 1'b0;
        s.key_size  = KEY_128;
        s.key       = '0;
        for (int unsigned c = 0; c < NumContexts; c++) sb.install_begin(8'(c), s);
      end else begin
        s.installed = (op == KL_INSTALL);
        s.key_size  = size;
        s.key       = (op == KL_INSTALL) ? key : '0;
        sb.install_begin(ctx, s);
      end
    end
    kl.request(op, ctx, size, key, exp, status);
    if (exp == KLR_OK) begin
      if (op == KL_ZERO_ALL) begin
        for (int unsigned c = 0; c < NumContexts; c++) sb.install_end(8'(c), s, 1'b1);
      end else begin
        sb.install_end(ctx, s, 1'b1);
      end
    end
  endtask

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
    if (AesKeySizes[0]) sizes.push_back(KEY_128);
    if (AesKeySizes[1]) sizes.push_back(KEY_192);
    if (AesKeySizes[2]) sizes.push_back(KEY_256);
    return sizes[$urandom_range(sizes.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function void report();
    string msg;
    sb.report();
    cov.report();
    msg = $sformatf("bus: %0d read bursts, %0d read beats, %0d write bursts, %0d write beats",
                    slv.rd_bursts, slv.rd_beats, slv.wr_bursts, slv.wr_beats);
    msg = {msg, $sformatf(", %0d APB transfers, %0d key-load requests", apb.transfers,
                          kl.requests)};
    jice_env_report::info(msg);
    if (mem.stray_writes != 0) begin
      jice_env_report::error($sformatf("%0d bytes written outside every buffer", mem.stray_writes));
    end
  endfunction

endclass : jice_env
