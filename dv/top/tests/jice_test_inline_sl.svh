// top_inline_sl: the SecTAG short length (IEEE Std 802.1AE-2018, 9.7; inline port
// specification, "Frame format" and "Errors"). For every built key size, both directions, every
// mode (integrity only, confidentiality, offsets 0 and 30) and AAD_LEN 20 and 28, back to back
// under mild egress backpressure: secure data of 0, 1, 2, 15, 16, 17, 32, 46, 47, 48 and 49
// octets (SL 0 and 1..47; 0 octets is MALFORMED), protected and validated; every validated frame
// with SL nonzero again padded after its ICV (1, 16, up to the 60-byte minimum Ethernet frame,
// and 1..64 random octets), the padding dropped; SL octets that do not fit the frame (protect:
// SL one off, 0 for a short frame, 48, a reserved bit; validate: a frame cut inside its ICV) are
// MALFORMED; a validated frame whose SL was lowered by one after protection fails its ICV check
// (its last data octet is taken as padding). The reference model predicts every frame and the
// outcome the test means is checked against it; the scoreboard checks every byte, the status
// word (flags, direction, context) and continuity; the frame counters are compared at the end.
class jice_test_inline_sl extends jice_test_inline_base;

  localparam int unsigned IcvBytes = 16;
  localparam int unsigned EthMinBytes = 60;  // the 64-byte minimum frame without its FCS

  int unsigned n_padded;
  int unsigned n_bad;

  function new(jice_env env);
    super.new("top_inline_sl", env);
    max_cycles = 3_000_000;
  endfunction

  virtual task body();
    int unsigned    secure[11] = '{0, 1, 2, 15, 16, 17, 32, 46, 47, 48, 49};
    jice_key_size_e sizes[$];
    bit       [7:0] ctxs[$];
    bring_up(1, 4);
    env.snk.set_backpressure(80);
    for (int unsigned k = 0; k < 3; k++) begin
      if (SpecAesKeySizes[k]) sizes.push_back(jice_key_size_e'(k));
    end
    foreach (sizes[s]) begin
      setup_sa(8'(s + 1), sizes[s], 32'd0, 32'd1);
      ctxs.push_back(8'(s + 1));
    end
    n_padded = 0;
    n_bad    = 0;
    foreach (ctxs[c]) begin
      for (int unsigned m = 0; m < 4; m++) begin
        for (int unsigned a = 0; a < 2; a++) begin
          foreach (secure[i]) one_length(ctxs[c], m, a ? 28 : 20, secure[i]);
        end
      end
    end
    finish_inline(name);
    if (n_padded == 0) jice_env_report::error($sformatf("%s: no padded frame", name));
    jice_env_report::info(
      $sformatf("%s: %0d frames, %0d padded, %0d with a bad SL", name, n_frames, n_padded, n_bad));
  endtask

  // The frames of one secure-data length s in mode m (3: the offset mode at 30)
  task one_length(bit [7:0] ctx, int unsigned m, int unsigned aad, int unsigned s);
    jice_inl_frame f;
    bit      [1:0] mode;
    int unsigned   ofs;
    int unsigned   pads[4];
    int            good;
    mode = (m == 3) ? jice_ref_inline::ModeConfOfs : 2'(m);
    ofs  = (m == 3) ? 30 : 0;
    good = (s == 0) ? int'(FlagMalformed) : 0;
    send(protect_frame(ctx, mode, ofs, aad, s), good);
    send(rx_frame(ctx, mode, ofs, aad, s), good);
    if (s == 0) begin
      n_bad += 2;
      return;
    end
    if (s < 48) begin
      // padded after the ICV: the ICV is found at SecTAG + SL, the padding dropped
      pads[0] = 1;
      pads[1] = 16;
      pads[2] = (aad + s + IcvBytes < EthMinBytes) ? EthMinBytes - (aad + s + IcvBytes) : 2;
      pads[3] = $urandom_range(64, 1);
      foreach (pads[k]) begin
        f = rx_frame(ctx, mode, ofs, aad, s);
        for (int unsigned j = 0; j < pads[k]; j++) f.ingress.push_back(8'($urandom()));
        send(f, 0);
        n_padded++;
      end
      // cut inside the ICV
      f = rx_frame(ctx, mode, ofs, aad, s);
      repeat ($urandom_range(IcvBytes, 1)) void'(f.ingress.pop_back());
      send(f, FlagMalformed);
      n_bad++;
      // SL lowered by one after protection: the last data octet is padding, the ICV fails
      if (s > 1) begin
        f = rx_frame(ctx, mode, ofs, aad, s);
        f.ingress[15] = f.ingress[15] - 8'd1;
        send(f, FlagIcv);
        n_bad++;
      end
    end
    // a protected frame whose SL octet does not fit it
    f = protect_frame(ctx, mode, ofs, aad, s);
    case (s % 4)
      0: f.ingress[15] = 8'(s % 47 + 1);
      1: f.ingress[15] = 8'd48;
      2: f.ingress[15] = f.ingress[15] | 8'h40;
      default: f.ingress[15] = (s < 48) ? 8'h00 : 8'd47;
    endcase
    send(f, FlagMalformed);
    n_bad++;
  endtask

  // A frame to validate with s octets of secure data at the context's next receive PN
  function jice_inl_frame rx_frame(bit [7:0] ctx, bit [1:0] mode, int unsigned ofs,
                                   int unsigned aad, int unsigned s);
    return validate_frame(ctx, mode, ofs, aad, s, 32'(env.inl_model.rx_next_pn[ctx]));
  endfunction

endclass : jice_test_inline_sl
