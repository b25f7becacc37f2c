// top_inline_xpn_thresh: the PN threshold event of XPN contexts (inline port specification,
// "Transmit PN"; context store, "PN threshold events"; registers INL_XPN_THRESH_HI and _LO,
// IRQ_STATUS.INL_PN, INL_PN_CTX) and the key-load operation KL_SET_TX_PN against it
// (programming model, "Key-load port"). Expected events come from the inline reference model
// (jice_ref_inline: event at PN >= threshold, once per key, queued per context).
// * Threshold 2^32 + 2 on the first context (XPN, initial PN 2^32 - 2): protect frames cross
//   2^32; the frame with PN 2^32 + 2 raises the event once, later frames none; a 32-bit context
//   with a PN above the XPN threshold's low half raises nothing (INL_PN_THRESH applies to it).
// * An install of the last context above the threshold warns at once.
// * KL_SET_TX_PN: a set below the threshold raises nothing, one above it warns at once and the
//   next frame takes the set PN; a later set below the current PN changes nothing.
// * Several contexts cross together (first, three in between and the last, frames interleaved)
//   while INL_PN is held: each context is reported exactly once, none lost, through one W1C of
//   IRQ_STATUS.INL_PN per event, and nothing follows the last.
class jice_test_inline_xpn_thresh extends jice_test_inline_xpn;

  localparam bit [63:0] Thresh = 64'h1_0000_0002;

  function new(jice_env env);
    super.new(env);
    name       = "top_inline_xpn_thresh";
    max_cycles = 3_000_000;
  endfunction

  task set_xpn_thresh(bit [63:0] t);
    env.apb.write(jice_regmap_pkg::RegInlXpnThreshHi, t[63:32]);
    env.apb.write(jice_regmap_pkg::RegInlXpnThreshLo, t[31:0]);
    env.inl_model.xpn_thresh = t;
  endtask

  // KL_SET_TX_PN between frames of ctx; the inline model follows the programming model's rule
  task set_tx_pn(bit [7:0] ctx, bit [63:0] v);
    jice_sa_t        sa;
    jice_kl_status_e st;
    env.wait_frames_ctx(ctx);
    sa         = jice_sa_default();
    sa.next_pn = v;
    env.key_op(KL_SET_TX_PN, ctx, KEY_128, '0, st, sa);
    if (st != KLR_OK) begin
      jice_env_report::error($sformatf("%s: KL_SET_TX_PN ctx %0d answered %s", name, ctx, st.name()
                             ));
    end
    env.inl_model.set_tx_pn_op(ctx, v);
  endtask

  // Reads INL_PN_CTX and clears INL_PN until no event is left; returns the contexts reported
  task collect_events(ref int unsigned seen[$]);
    bit [31:0] v;
    seen.delete();
    for (int unsigned n = 0; n < SpecNumContexts + 2; n++) begin
      repeat (40) @(posedge env.rst_vif.apb_clk);
      env.apb.read(jice_regmap_pkg::RegInlPnCtx, v);
      if (!v[31]) return;
      seen.push_back(int'(v[7:0]));
      clear_pn_event();
    end
    jice_env_report::error({name, ": INL_PN_CTX never emptied"});
  endtask

  virtual task body();
    bit [7:0] first;
    bit [7:0] last;
    bit [7:0] group[$];
    int unsigned seen[$];
    bring_up(1, 4);
    env.snk.ready_pct = 80;
    env.sw.set_irq_enable(32'(1) << jice_regmap_pkg::IrqEnableInlPnLsb);
    first = 8'd0;
    last  = 8'(SpecNumContexts - 1);
    set_xpn_thresh(Thresh);

    // Crossing 2^32 up to the threshold on the first context; a 32-bit context beside it
    setup_xpn(first, KEY_256, 1'b1, 64'hffff_fffe);
    setup_xpn(8'd1, KEY_128, 1'b0, 64'h0000_0000_1000_0000);
    for (int unsigned k = 0; k < 7; k++) begin
      p(first, 0);  // PNs 2^32 - 2 .. 2^32 + 4: 2^32 + 2 reaches the threshold
      p(8'd1, 0);
    end
    drained("crossing");
    check_pn_event("first context at the XPN threshold");
    clear_pn_event();
    check_pn_event("after the W1C: nothing more");
    if (env.inl_model.tx_next_pn[first] != 65'h1_0000_0005) begin
      jice_env_report::error($sformatf(
                             "%s: first context at PN %h", name, env.inl_model.tx_next_pn[first]));
    end

    // An install of the last context above the threshold warns at once
    setup_xpn(last, KEY_128, 1'b1, Thresh + 64'd3);
    repeat (40) @(posedge env.rst_vif.apb_clk);
    check_pn_event("install of the last context above the threshold");
    clear_pn_event();
    p(last, 0);
    drained("last context");
    check_pn_event("frames after the warned install");

    // KL_SET_TX_PN below and above the threshold
    setup_xpn(8'd2, KEY_128, 1'b1, 64'h10);
    p(8'd2, 0);
    set_tx_pn(8'd2, Thresh - 64'd10);
    p(8'd2, 0);
    drained("set below the threshold");
    check_pn_event("KL_SET_TX_PN below the threshold");
    set_tx_pn(8'd2, 64'h2_0000_0000);
    repeat (40) @(posedge env.rst_vif.apb_clk);
    check_pn_event("KL_SET_TX_PN above the threshold");
    clear_pn_event();
    p(8'd2, 0);  // PN 2^33
    set_tx_pn(8'd2, 64'h20);  // below the current PN: nothing changes
    p(8'd2, 0);  // PN 2^33 + 1
    drained("after the sets");
    check_pn_event("frames after the set");
    if (env.inl_model.tx_next_pn[2] != 65'h2_0000_0002) begin
      jice_env_report::error(
        $sformatf("%s: context 2 at PN %h after the sets", name, env.inl_model.tx_next_pn[2]));
    end

    // Five contexts cross together while INL_PN is held by the first of them
    group = '{first, 8'd1, 8'd2, 8'd3, last};
    foreach (group[i]) setup_xpn(group[i], KEY_128, 1'b1, Thresh - 64'd2);
    for (int unsigned k = 0; k < 4; k++) begin
      foreach (group[i]) p(group[i], 0);  // the third frame of each takes the threshold PN
    end
    drained("contexts crossing together");
    collect_events(seen);
    if (seen.size() != group.size()) begin
      jice_env_report::error(
        $sformatf("%s: %0d events reported for %0d contexts", name, seen.size(), group.size()));
    end
    foreach (group[i]) begin
      int q[$];
      q = seen.find_index() with (item == int'(group[i]));
      if (q.size() != 1) begin
        jice_env_report::error($sformatf(
                               "%s: context %0d reported %0d times", name, group[i], q.size()));
      end
    end
    check_pn_event("after every event was taken");

    set_xpn_thresh(64'hc000_0000_0000_0000);
    env.sw.set_irq_enable('0);
    finish_inline(name);
    jice_env_report::info($sformatf(
                          "%s: %0d frames, %0d events in the group", name, n_frames, seen.size()));
  endtask

endclass : jice_test_inline_xpn_thresh
