// top_inline_ecc: frames on a PN word with an uncorrectable error (context store specification,
// "ECC"; inline port specification, "Receive replay state" and "Errors"). In three rounds on one
// inline context with a replay window (the double-bit error in code word 0 within the lowest
// acceptable PN, in code word 2 within the window, and one data and one check bit of code word
// 0), between frames of the context, the RAM backdoor (jice_ecc_bind) flips two bits of its PN
// word; the key word stays clean. Then, between good frames of a clean context: every frame of
// the context leaves with CTX_ERR alone, zeroed (a frame start reads the PN word in both
// directions: validated frames at PNs that would pass, a forged one, a MALFORMED one, protect
// frames); a later frame fails too, so nothing rewrote the word. IRQ_STATUS.CTX_ECC is set,
// CTX_ECC_CORR stays 0. A new install rewrites the word (its read of the replaced word sets
// CTX_ECC once more) and frames pass again. The expected flags come from the inline model with
// its PN-word error flag (pn_err); the test states the flags it means and the model must agree.
// The frame counters are compared after every step.
class jice_test_inline_ecc extends jice_test_inline_base;

  // PN word of the context store (its specification, "ECC": 163 data bits, code word 0 bits
  // 63:0 with check bits 170:163, code word 2 bits 162:128 holding the window at 161:130)
  localparam int unsigned PnCheckLsb = 163;  // check bits of PN code word 0
  localparam int unsigned PnWindowLsb = 130;  // replay window, in code word 2

  bit [7:0] ctx_err_ctx;  // the context whose PN word is corrupted
  bit [7:0] ctx_clean;  // frames around them, never corrupted

  function new(jice_env env);
    super.new("top_inline_ecc", env);
    max_cycles = 3_000_000;
  endfunction

  virtual task body();
    int unsigned flips[3][$];
    if (!jice_ecc_probe::present) begin
      jice_env_report::error({name, ": the RAM backdoor (jice_ecc_bind) is not in the build"});
      return;
    end
    ctx_err_ctx = 8'(SpecNumContexts - 1);
    ctx_clean   = 8'(SpecNumContexts - 2);
    bring_up(1, 4);
    env.snk.set_backpressure(60, 2);
    setup_sa(ctx_clean, jice_env::rand_key_size(), 32'd16, 32'd1);
    flips[0] = '{4, 21};  // receive next PN bits 4 and 21
    flips[1] = '{PnWindowLsb + 2, PnWindowLsb + 30};  // window bits 2 and 30
    flips[2] = '{40, PnCheckLsb + 3};  // a data bit and a check bit of code word 0
    for (int unsigned r = 0; r < 3; r++) round(r, flips[r]);
    env.apb.read_check(jice_regmap_pkg::RegCtxEccCorr, '0, '1, {name, ": CTX_ECC_CORR"});
    finish_inline(name);
  endtask

  // A good validated frame of ctx at pn, with the flags the test means, after a clean frame
  function void good(bit [7:0] ctx, bit [31:0] pn, int exp, int unsigned user_len = 90);
    jice_inl_frame f;
    f = validate_frame(ctx, jice_ref_inline::ModeConf, 0, 28, user_len, pn);
    f.name = $sformatf("%s ctx %0d pn %0d", name, ctx, pn);
    send(f, exp);
  endfunction

  // A clean frame between two frames of the corrupted context, each direction in turn
  function void clean_frame(int unsigned i);
    if (i % 2 == 0) begin
      good(ctx_clean, env.inl_model.rx_next_pn[ctx_clean][31:0], 0, 40 + i);
    end else begin
      send(protect_frame(ctx_clean, jice_ref_inline::ModeConf, 0, 20, 70 + i), 0);
    end
  endfunction

  task round(int unsigned r, int unsigned bits[$]);
    bit [31:0] base;
    jice_inl_frame f;
    base = 32'd1000 * (r + 1);
    setup_sa(ctx_err_ctx, jice_env::rand_key_size(), 32'd8, base);
    good(ctx_err_ctx, base, 0);
    good(ctx_err_ctx, base + 1, 0);
    good(ctx_err_ctx, base + 3, 0);
    drained($sformatf("%s round %0d before the flip", name, r));
    // the flip lands between frames of the context: none of them is in the port
    env.sa_busy[ctx_err_ctx] = 1'b1;
    env.wait_frames_ctx(ctx_err_ctx);
    jice_ecc_probe::flip(1'b1, ctx_err_ctx, bits);
    env.inl_model.pn_err[ctx_err_ctx] = 1'b1;
    env.sa_busy[ctx_err_ctx] = 1'b0;
    // frames that would pass and move the state, a forged and a MALFORMED one, protect frames
    good(ctx_err_ctx, base + 4, FlagCtxErr);
    clean_frame(0);
    good(ctx_err_ctx, base + 5, FlagCtxErr);
    clean_frame(1);
    f = validate_frame(ctx_err_ctx, jice_ref_inline::ModeConf, 0, 28, 80, base + 6, FORGE_ICV);
    f.name = $sformatf("%s forged pn %0d", name, base + 6);
    send(f, FlagCtxErr);
    clean_frame(2);
    f = validate_frame(ctx_err_ctx, jice_ref_inline::ModeConf, 0, 28, 0, base + 7, FORGE_NONE, 27);
    f.name = $sformatf("%s malformed pn %0d", name, base + 7);
    send(f, FlagCtxErr);
    clean_frame(3);
    send(protect_frame(ctx_err_ctx, 2'($urandom_range(2)), 0, 20, 100), FlagCtxErr);
    clean_frame(4);
    // the word was not rewritten by a frame end: a later frame still fails
    good(ctx_err_ctx, base + 8, FlagCtxErr, 300);
    clean_frame(5);
    drained($sformatf("%s round %0d on the corrupt PN word", name, r));
    check_ecc_irq(1'b1, "after frame starts on an uncorrectable PN word");
    // a new install rewrites the word; it reads the replaced word first (CTX_ECC again)
    setup_sa(ctx_err_ctx, jice_env::rand_key_size(), 32'd8, base + 100);
    check_ecc_irq(1'b1, "after the install that read the replaced uncorrectable PN word");
    good(ctx_err_ctx, base + 100, 0);
    clean_frame(6);
    good(ctx_err_ctx, base + 101, 0);
    send(protect_frame(ctx_err_ctx, jice_ref_inline::ModeConf, 0, 20, 50), 0);
    drained($sformatf("%s round %0d after the new install", name, r));
    check_ecc_irq(1'b0, "after frames on the rewritten PN word");
  endtask

  // IRQ_STATUS.CTX_ECC against exp, then cleared (W1C)
  task check_ecc_irq(bit exp, string what);
    bit [31:0] v;
    repeat (30) @(posedge env.rst_vif.clk);
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    if (v[jice_regmap_pkg::IrqStatusCtxEccLsb] != exp) begin
      jice_env_report::error($sformatf(
                             "%s: IRQ_STATUS.CTX_ECC is %0d %s, expected %0d",
                             name,
                             v[jice_regmap_pkg::IrqStatusCtxEccLsb],
                             what,
                             exp
                             ));
    end
    env.apb.write(jice_regmap_pkg::RegIrqStatus, 32'd1 << jice_regmap_pkg::IrqStatusCtxEccLsb);
  endtask

endclass : jice_test_inline_ecc
