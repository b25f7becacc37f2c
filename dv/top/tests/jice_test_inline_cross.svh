// top_inline_cross: one good frame of every cell of the inline frame cover point (test plan,
// "Cover points", inline frame): each mode and offset class (integrity only, confidentiality,
// confidentiality with offset 0, 30, 50 and another offset) x direction (protect, validate) x
// ceil(frame bytes / 16) mod q x each built key size, on one context per key size. The user data
// length of each frame is chosen so that the ingress frame (AAD_LEN bytes of header and the
// user data, and the 16-byte ICV of a validated frame) has the block count of its cell; AAD_LEN
// is 20 or 28 (SCI sent) in turn. Validated frames come from the transmitter model at the next
// PN of the receiver (replay window 0, in order). Every frame must leave with no status flag;
// egress bytes are checked against jice_ref_inline by the inline scoreboard, and the frame
// counters at the end. Mild ingress gaps and egress backpressure.
class jice_test_inline_cross extends jice_test_inline_base;

  localparam int unsigned Q = SpecGhashLanes;
  localparam int unsigned NumModeClasses = 6;
  localparam int unsigned IcvBytes = 16;
  localparam int unsigned UserMinBytes = 40;  // user data beyond the confidentiality offset

  function new(jice_env env);
    super.new("top_inline_cross", env);
    max_cycles = 2_000_000;
  endfunction

  virtual task body();
    jice_key_size_e sizes[$];
    int unsigned    n_cells;
    bring_up(1, 4);
    env.snk.set_backpressure(85);
    env.src.gap_pct = 10;
    for (int unsigned k = 0; k < 3; k++) begin
      if (SpecAesKeySizes[k]) sizes.push_back(jice_key_size_e'(k));
    end
    foreach (sizes[s]) setup_sa(8'(s + 1), sizes[s], 32'd0, 32'd1);
    n_cells = 0;
    foreach (sizes[s]) begin
      for (int unsigned m = 0; m < NumModeClasses; m++) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          for (int unsigned r = 0; r < Q; r++) begin
            send(cell_frame(8'(s + 1), m, dir[0], r, n_cells), 0);
            n_cells++;
          end
        end
      end
    end
    finish_inline(name);
    jice_env_report::info($sformatf("%s: %0d frames, one per cell", name, n_cells));
  endtask

  // The frame of one cell: mode class m (0 integrity, 1 confidentiality, 2..5 offset 0, 30, 50
  // and another), direction dir, block count residue r; n varies AAD_LEN and the other offset
  function jice_inl_frame cell_frame(bit [7:0] ctx, int unsigned m, bit dir, int unsigned r,
                                     int unsigned n);
    bit   [1:0] mode;
    int unsigned ofs;
    int unsigned aad;
    int unsigned user;
    int unsigned extra;
    case (m)
      0: mode = jice_ref_inline::ModeIntegrity;
      1: mode = jice_ref_inline::ModeConf;
      default: mode = jice_ref_inline::ModeConfOfs;
    endcase
    case (m)
      3: ofs = 30;
      4: ofs = 50;
      5: ofs = 1 + (n * 7) % 29;  // 1..29, never 0, 30 or 50
      default: ofs = 0;
    endcase
    aad   = (n % 2 == 0) ? 20 : 28;
    extra = (dir == jice_ref_inline::DirValidate) ? IcvBytes : 0;
    user  = ofs + UserMinBytes + (n % 16);
    while (((aad + user + extra + 15) / 16) % Q != r) user++;
    if (dir == jice_ref_inline::DirProtect) return protect_frame(ctx, mode, ofs, aad, user);
    return validate_frame(ctx, mode, ofs, aad, user, 32'(env.inl_model.rx_next_pn[ctx]));
  endfunction

endclass : jice_test_inline_cross
