// top_inline_vectors: every case of the MACsec vector file (+macsec=PATH, default
// dv/tests/cases/macsec.jsonl; frames built and protected with scapy's MACsec layer or the
// cryptography package, independently of the engine and of the model) through the inline port
// in both directions. Each case installs its key and SCI on a context of a small pool, with the
// case's PN as the initial PN. A "pass" case: protect of the plaintext frame (the PN field
// zeroed on every other case, so the engine must write it) must give the protected frame
// bit-exactly; validate of the protected frame (sideband PN = the case's PN) must give the
// plaintext frame with no flag; the same frame again is a replay (window 0: REPLAY_FAIL, the
// model's prediction). A "fail" (forged) case: validate must give the case's decrypted bytes
// with ICV_FAIL alone. A padded case (SL nonzero, octets after the ICV) validates the padded
// frame, whose padding must be dropped, and protects to the frame without the padding; the file
// must hold padded cases. The model must agree with every vector (checked at prediction). A few
// frames have gaps; the egress has mild random backpressure. Prints one line per 50 cases and
// "N passed, N failed" over the cases.
class jice_test_inline_vectors extends jice_test_inline_base;

  localparam int unsigned PoolSize = 8;  // contexts installed in turn

  function new(jice_env env);
    super.new("top_inline_vectors", env);
    max_cycles = 4_000_000;
  endfunction

  virtual task body();
    jice_inl_vector vecs[$];
    int             bad;
    string          path;
    jice_inl_frame  frames[$];
    int unsigned    case_of[$];
    int unsigned    n_pass;
    int unsigned    n_fail;
    int unsigned    first_ctx;
    path = "dv/tests/cases/macsec.jsonl";
    void'($value$plusargs("macsec=%s", path));
    jice_inl_vector::load(path, vecs, bad);
    if (bad < 0) begin
      jice_env_report::error($sformatf("cannot open the MACsec vector file %s", path));
      return;
    end
    if (bad != 0) jice_env_report::error($sformatf("%s: %0d lines do not parse", path, bad));
    begin
      int unsigned n_pad;
      n_pad = 0;
      foreach (vecs[k]) if (vecs[k].pad != 0) n_pad++;
      if (n_pad == 0) jice_env_report::error($sformatf("%s: no padded case", path));
      else $display("macsec vectors: %0d padded cases (SL nonzero)", n_pad);
    end
    if (vecs.size() < 300) begin
      jice_env_report::error($sformatf("%s: only %0d cases", path, vecs.size()));
    end
    bring_up(1, 4);
    env.snk.set_backpressure(85);
    env.src.gap_pct = 20;
    first_ctx = SpecNumContexts - PoolSize;
    foreach (vecs[i]) begin
      jice_inl_vector v;
      bit [7:0]       ctx;
      jice_inl_frame  fs[$];
      v   = vecs[i];
      ctx = 8'(first_ctx + i % PoolSize);
      setup_sa(ctx, v.key_size(), 32'd0, v.pn, jice_policy_all(), v.key_field(), v.sci);
      run_case(v, ctx, i, fs);
      foreach (fs[k]) begin
        frames.push_back(fs[k]);
        case_of.push_back(i);
      end
      if (i % 50 == 49) begin
        jice_env_report::info($sformatf(
                              "top_inline_vectors: %0d of %0d cases queued", i + 1, vecs.size()));
      end
    end
    env.wait_frames();
    // a case passes when every frame of it left the egress and matched
    begin
      bit case_bad[];
      case_bad = new[vecs.size()];
      foreach (frames[k]) if (!frames[k].checked || frames[k].failed) case_bad[case_of[k]] = 1'b1;
      n_pass = 0;
      n_fail = 0;
      foreach (case_bad[i]) begin
        if (case_bad[i]) begin
          n_fail++;
          $display("FAILED case %s", vecs[i].name);
        end else begin
          n_pass++;
        end
      end
    end
    finish_inline("top_inline_vectors");
    $display("macsec vectors through the engine: %0d cases from %s", vecs.size(), path);
    $display("%0d passed, %0d failed", n_pass, n_fail);
  endtask

  task run_case(jice_inl_vector v, bit [7:0] ctx, int unsigned i, ref jice_inl_frame fs[$]);
    jice_inl_frame f;
    if (v.expect_pass) begin
      f         = new(v.name);
      f.sb      = make_sb(ctx, jice_ref_inline::DirProtect, v.mode, v.conf_offset, v.aad_len,
                          $urandom());
      f.ingress = v.frame;
      if (i % 2 == 1) for (int unsigned k = 16; k < 20; k++) f.ingress[k] = 8'h00;
      f.has_vec    = 1'b1;
      f.vec_egress = v.prot_unpadded();
      f.vec_flags  = '0;
      f.gaps_inside = (i % 7 == 3);
      send(f);
      fs.push_back(f);
      f         = new(v.name);
      f.sb      = make_sb(ctx, jice_ref_inline::DirValidate, v.mode, v.conf_offset, v.aad_len,
                          v.pn);
      f.ingress = v.prot;
      f.has_vec    = 1'b1;
      f.vec_egress = v.frame;
      f.vec_flags  = '0;
      send(f);
      fs.push_back(f);
      // the same frame again: a replay of the PN just accepted (window 0)
      f         = new({v.name, "-replayed"});
      f.sb      = make_sb(ctx, jice_ref_inline::DirValidate, v.mode, v.conf_offset, v.aad_len,
                          v.pn);
      f.ingress = v.prot;
      send(f, FlagReplay);
      fs.push_back(f);
    end else begin
      f         = new(v.name);
      f.sb      = make_sb(ctx, jice_ref_inline::DirValidate, v.mode, v.conf_offset, v.aad_len,
                          v.pn);
      f.ingress = v.prot;
      f.has_vec    = 1'b1;
      f.vec_egress = v.frame;
      f.vec_flags  = FlagIcv;
      send(f);
      fs.push_back(f);
    end
  endtask

endclass : jice_test_inline_vectors
