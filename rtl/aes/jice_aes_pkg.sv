// AES unit package: composite-field S-box arithmetic, round functions, the on-the-fly key step,
// per-round control constants and the latency of the AES pipeline.
//
// S-box: GF(2^8) (FIPS 197 polynomial x^8+x^4+x^3+x+1) is mapped onto GF((2^4)^2) with GF(2^4)
// modulo x^4+x+1 and GF((2^4)^2) modulo y^2+y+lambda, lambda = x^3+x^2. The isomorphism sends
// the AES generator x to the root beta = {0011}y+{0100} of the AES polynomial; its matrix, the
// inverse and the inverse fused with the affine transform are derived at elaboration from beta.
// The S-box runs in three register stages: s1 (map, norm d = lambda*ah^2 + ah*al + al^2), s2
// (inversion of d in GF(2^4)), s3 (products by d^-1, inverse map and affine transform).
// Key schedule window: word a of a jice_aes_win_t holds w[n-1-a], n = words known so far.
// The functions called per byte or per round carry a Verilator no_inline_task comment: called
// rather than inlined, they keep the simulation build small; synthesis ignores the comment.
package jice_aes_pkg;

  import jice_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Pipeline shape
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AesStagesPerRound = 4;  // three S-box stages, one SR/MC/ARK stage
  localparam int unsigned AesMaxRounds = 14;  // AES-256
  localparam int unsigned AesRoundWidth = 4;  // round number 1..14; 15 is past every Nr
  localparam logic [AesRoundWidth-1:0] AesRoundPast = 4'd15;
  localparam int unsigned AesIterSlots = 4;  // blocks interleaved in the iterative loop
  localparam int unsigned AesSbWidth = 12;  // bits per byte between S-box stages

  // Number of rounds of the largest configured key size (bit0 128, bit1 192, bit2 256)
  function automatic int unsigned jice_aes_max_rounds(bit [2:0] key_sizes);
    if (key_sizes[2]) return AesMaxRounds;
    if (key_sizes[1]) return 12;
    if (key_sizes[0]) return 10;
    return 0;
  endfunction

  // Cycles from the input transfer to the output. Unrolled: the fixed latency of every block.
  // Iterative: the largest latency; a block of Nr rounds takes 4*Nr cycles plus the time it
  // waits in the loop for older blocks to leave, and never more than this value.
  // The iterative bound equals the unrolled latency (see jice_aes_iter), so the implementation
  // flag does not change the figure.
  function automatic int unsigned jice_aes_latency(bit unrolled, bit [2:0] key_sizes);
    int unsigned unused_impl;
    unused_impl = 32'(unrolled);
    return AesStagesPerRound * jice_aes_max_rounds(key_sizes);
  endfunction

  // Blocks in flight at most (entries a delay FIFO beside the pipeline needs)
  function automatic int unsigned jice_aes_max_in_flight(bit unrolled, bit [2:0] key_sizes);
    if (unrolled) return jice_aes_latency(unrolled, key_sizes);
    return AesIterSlots;
  endfunction

  // Key-schedule window words kept in the stage registers: Nk of the largest configured size
  function automatic int unsigned jice_aes_win_words(bit [2:0] key_sizes);
    if (key_sizes[2]) return 8;
    if (key_sizes[1]) return 6;
    if (key_sizes[0]) return 4;
    return 0;
  endfunction

  // One-hot {256, 192, 128} of a key size, restricted to the configured sizes. Decoding through
  // the configuration mask lets synthesis drop the logic of sizes that are not built.
  function automatic logic [2:0] jice_aes_size_oh(jice_key_size_e size, bit [2:0] key_sizes);
    logic [2:0] oh;
    oh[0] = (size == KEY_128) && key_sizes[0];
    oh[1] = (size == KEY_192) && key_sizes[1];
    oh[2] = (size == KEY_256) && key_sizes[2];
    return oh;
  endfunction

  function automatic logic jice_aes_size_built(jice_key_size_e size, bit [2:0] key_sizes);
    return |jice_aes_size_oh(size, key_sizes);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // GF(2^4), polynomial x^4 + x + 1
  // ---------------------------------------------------------------------------------------------
  typedef logic [3:0] jice_gf4_t;

  localparam jice_gf4_t GfLambda = 4'hC;  // y^2 + y + lambda is irreducible over GF(2^4)

  // Product of a and b: the partial products p0..p6 reduced by x^4 = x + 1, x^5 = x^2 + x,
  // x^6 = x^3 + x^2
  function automatic jice_gf4_t jice_gf4_mul(jice_gf4_t a, jice_gf4_t b);
    logic [6:0] p;
    p[0] = a[0] & b[0];
    p[1] = (a[1] & b[0]) ^ (a[0] & b[1]);
    p[2] = (a[2] & b[0]) ^ (a[1] & b[1]) ^ (a[0] & b[2]);
    p[3] = (a[3] & b[0]) ^ (a[2] & b[1]) ^ (a[1] & b[2]) ^ (a[0] & b[3]);
    p[4] = (a[3] & b[1]) ^ (a[2] & b[2]) ^ (a[1] & b[3]);
    p[5] = (a[3] & b[2]) ^ (a[2] & b[3]);
    p[6] = a[3] & b[3];
    return {p[3] ^ p[6], p[2] ^ p[5] ^ p[6], p[1] ^ p[4] ^ p[5], p[0] ^ p[4]};
  endfunction

  // a^2 is linear: (a3 x^3 + a2 x^2 + a1 x + a0)^2 = a3 (x^3 + x^2) + a2 (x + 1) + a1 x^2 + a0
  function automatic jice_gf4_t jice_gf4_sq(jice_gf4_t a);
    return {a[3], a[3] ^ a[1], a[2], a[2] ^ a[0]};
  endfunction

  // a^-1 = a^14 (0 maps to 0), written as the algebraic normal form of a^14 per output bit
  function automatic jice_gf4_t jice_gf4_inv(jice_gf4_t a);
    jice_gf4_t q;
    q[0] = a[0] ^ a[1] ^ a[2] ^ a[3] ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ (a[0] & a[1] & a[2])
         ^ (a[1] & a[2] & a[3]);
    q[1] = a[3] ^ (a[0] & a[1]) ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ (a[1] & a[3])
         ^ (a[0] & a[1] & a[3]);
    q[2] = a[2] ^ a[3] ^ (a[0] & a[1]) ^ (a[0] & a[2]) ^ (a[0] & a[3]) ^ (a[0] & a[2] & a[3]);
    q[3] = a[1] ^ a[2] ^ a[3] ^ (a[0] & a[3]) ^ (a[1] & a[3]) ^ (a[2] & a[3])
         ^ (a[1] & a[2] & a[3]);
    return q;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // GF((2^4)^2), polynomial y^2 + y + lambda; element {h, l} = h*y + l
  // ---------------------------------------------------------------------------------------------
  localparam logic [7:0] GfIsoRoot = 8'h34;  // beta: root of x^8+x^4+x^3+x+1 in GF((2^4)^2)

  function automatic logic [7:0] jice_gf16sq_mul(logic [7:0] a, logic [7:0] b);
    jice_gf4_t hh;
    jice_gf4_t h;
    jice_gf4_t l;
    hh = jice_gf4_mul(a[7:4], b[7:4]);
    h  = hh ^ jice_gf4_mul(a[7:4], b[3:0]) ^ jice_gf4_mul(a[3:0], b[7:4]);
    l  = jice_gf4_mul(hh, GfLambda) ^ jice_gf4_mul(a[3:0], b[3:0]);
    return {h, l};
  endfunction

  // 8x8 matrices over GF(2): row i gives the input bits that XOR into output bit i
  typedef logic [7:0][7:0] jice_aes_mat8_t;

  function automatic logic [7:0] jice_mat8_apply(jice_aes_mat8_t m, logic [7:0] x);
    logic [7:0] y;
    for (int unsigned i = 0; i < 8; i++) begin
      y[i] = ^(m[i] & x);
    end
    return y;
  endfunction

  // Matrix of a linear map from its column images: column j is the image of bit j
  function automatic jice_aes_mat8_t jice_mat8_from_cols(logic [7:0][7:0] col);
    jice_aes_mat8_t m;
    for (int unsigned i = 0; i < 8; i++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        m[i][j] = col[j][i];
      end
    end
    return m;
  endfunction

  // Isomorphism GF(2^8) -> GF((2^4)^2): x^j maps to beta^j
  function automatic jice_aes_mat8_t jice_aes_iso_mat();
    logic [7:0][7:0] col;
    col[0] = 8'h01;
    for (int unsigned j = 1; j < 8; j++) begin
      col[j] = jice_gf16sq_mul(col[j-1], GfIsoRoot);
    end
    return jice_mat8_from_cols(col);
  endfunction

  // Linear part of the FIPS 197 affine transform: b_i ^ b_(i+4) ^ b_(i+5) ^ b_(i+6) ^ b_(i+7)
  function automatic logic [7:0] jice_aes_affine_lin(logic [7:0] b);
    return b ^ {b[3:0], b[7:4]} ^ {b[4:0], b[7:5]} ^ {b[5:0], b[7:6]} ^ {b[6:0], b[7]};
  endfunction

  localparam logic [7:0] AesAffineConst = 8'h63;

  // Inverse isomorphism fused with the linear part of the affine transform. Column j is
  // A(iso^-1(e_j)); iso^-1(e_j) is found by an elaboration-time search over the 256 elements.
  function automatic jice_aes_mat8_t jice_aes_inv_iso_aff_mat();
    jice_aes_mat8_t iso;
    logic [7:0][7:0] col;
    iso = jice_aes_iso_mat();
    col = '0;
    for (int unsigned x = 0; x < 256; x++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        if (jice_mat8_apply(iso, 8'(x)) == 8'(1 << j)) begin
          col[j] = jice_aes_affine_lin(8'(x));
        end
      end
    end
    return jice_mat8_from_cols(col);
  endfunction

  localparam jice_aes_mat8_t AesIsoMat = jice_aes_iso_mat();
  localparam jice_aes_mat8_t AesInvIsoAffMat = jice_aes_inv_iso_aff_mat();

  // Elaboration check: beta is a root of the AES polynomial and the map is one to one
  function automatic bit jice_aes_iso_ok();
    logic [7:0] p;
    logic [7:0] acc;
    logic [255:0] seen;
    p   = 8'h01;
    acc = 8'h01;  // x^0 term
    for (int unsigned k = 1; k <= 8; k++) begin
      p = jice_gf16sq_mul(p, GfIsoRoot);
      if (k == 1 || k == 3 || k == 4 || k == 8) begin
        acc = acc ^ p;
      end
    end
    seen = '0;
    for (int unsigned x = 0; x < 256; x++) begin
      seen[jice_mat8_apply(AesIsoMat, 8'(x))] = 1'b1;
    end
    return (acc == 8'h00) && (&seen);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // S-box in three stages. Stage formats (12 bits per byte):
  //   s1 -> s2: {ah, ah ^ al, d}       s2 -> s3: {ah, ah ^ al, d^-1}
  // A bypassed byte rides in bits [11:4] of both formats and leaves s3 unchanged.
  // ---------------------------------------------------------------------------------------------
  typedef logic [AesSbWidth-1:0] jice_aes_sb_t;

  function automatic jice_aes_sb_t jice_aes_sbox_s1(logic [7:0] x);
    /* verilator no_inline_task */
    logic [7:0] a;
    jice_gf4_t  d;
    a = jice_mat8_apply(AesIsoMat, x);
    d = jice_gf4_mul(jice_gf4_sq(a[7:4]), GfLambda) ^ jice_gf4_mul(a[7:4], a[3:0])
      ^ jice_gf4_sq(a[3:0]);
    return {a[7:4], a[7:4] ^ a[3:0], d};
  endfunction

  function automatic jice_aes_sb_t jice_aes_sbox_s2(jice_aes_sb_t s);
    /* verilator no_inline_task */
    return {s[11:4], jice_gf4_inv(s[3:0])};
  endfunction

  // (ah y + al)^-1 = (ah d^-1) y + ((ah + al) d^-1)
  function automatic logic [7:0] jice_aes_sbox_s3(jice_aes_sb_t s);
    /* verilator no_inline_task */
    logic [7:0] inv;
    inv = {jice_gf4_mul(s[11:8], s[3:0]), jice_gf4_mul(s[7:4], s[3:0])};
    return jice_mat8_apply(AesInvIsoAffMat, inv) ^ AesAffineConst;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Round functions on a block-order state: byte 4c+r (row r, column c) at [127-8(4c+r) -: 8]
  // ---------------------------------------------------------------------------------------------
  function automatic logic [7:0] jice_aes_xtime(logic [7:0] b);
    return {b[6:0], 1'b0} ^ (8'h1b & {8{b[7]}});
  endfunction

  function automatic logic [127:0] jice_aes_shift_rows(logic [127:0] s);
    /* verilator no_inline_task */
    logic [127:0] o;
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned r = 0; r < 4; r++) begin
        o[127-8*(4*c+r)-:8] = s[127-8*(4*((c+r)%4)+r)-:8];
      end
    end
    return o;
  endfunction

  function automatic logic [31:0] jice_aes_mix_column(logic [31:0] col);
    logic [3:0][7:0] a;
    logic [3:0][7:0] b;
    for (int unsigned r = 0; r < 4; r++) begin
      a[r] = col[31-8*r-:8];
    end
    for (int unsigned r = 0; r < 4; r++) begin
      // b_r = 2 a_r + 3 a_(r+1) + a_(r+2) + a_(r+3)
      b[r] = jice_aes_xtime(a[r] ^ a[(r+1)%4]) ^ a[(r+1)%4] ^ a[(r+2)%4] ^ a[(r+3)%4];
    end
    return {b[0], b[1], b[2], b[3]};
  endfunction

  function automatic logic [127:0] jice_aes_mix_columns(logic [127:0] s);
    /* verilator no_inline_task */
    logic [127:0] o;
    for (int unsigned c = 0; c < 4; c++) begin
      o[127-32*c-:32] = jice_aes_mix_column(s[127-32*c-:32]);
    end
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Key schedule
  // ---------------------------------------------------------------------------------------------
  // Window of the last eight words: word a = w[n-1-a]. For Nk words known (n = Nk) it is the key
  // right-aligned, so win[0] = w[Nk-1] is always the SubWord input of round 1.
  typedef logic [7:0][31:0] jice_aes_win_t;

  // Control of one round for one key size. Round r produces w[n..n+3], n = Nk + 4(r-1), in its
  // fourth stage, using SubWord of its SubWord input, computed by the three S-box stages of the
  // same round.
  typedef struct packed {
    logic [3:0] sw_sel;  // new word k takes the SubWord term instead of w[n+k-1]
    logic       rot;     // SubWord term is RotWord, Rcon (i mod Nk = 0)
    logic [7:0] rcon;
    logic       look;    // next SubWord input is w[n+5], two words past the group
  } jice_aes_kctl_t;

  typedef struct packed {
    logic           bypass;  // r > Nr: the block passes the round unchanged
    logic           last;    // r = Nr: no MixColumns
    jice_aes_kctl_t key;
  } jice_aes_rctl_t;

  typedef jice_aes_rctl_t [2:0][15:0] jice_aes_rctl_tab_t;  // [size one-hot index][round]

  function automatic logic [7:0] jice_aes_rcon(int unsigned i);
    logic [7:0] rc;
    rc = 8'h01;
    for (int unsigned k = 1; k < i; k++) begin
      rc = jice_aes_xtime(rc);
    end
    return rc;
  endfunction

  function automatic jice_aes_rctl_t jice_aes_rctl_const(int unsigned nk, int unsigned r);
    jice_aes_rctl_t c;
    int unsigned nr;
    int unsigned n;
    int unsigned m;
    nr = nk + 6;
    c  = '0;
    if (r == 0 || r > nr) begin
      c.bypass = 1'b1;
      return c;
    end
    n      = nk + 4 * (r - 1);
    c.last = (r == nr);
    for (int unsigned k = 0; k < 4; k++) begin
      if ((n + k) % nk == 0) begin
        c.key.sw_sel[k] = 1'b1;
        c.key.rot       = 1'b1;
        c.key.rcon      = jice_aes_rcon((n + k) / nk);
      end else if (nk == 8 && (n + k) % 4 == 0) begin
        c.key.sw_sel[k] = 1'b1;  // AES-256: SubWord without RotWord and Rcon
      end
    end
    // SubWord input of the next round: w[i-1] for the word i of the next group that needs it
    m = 0;
    for (int unsigned k = 4; k < 8; k++) begin
      if ((n + k) % nk == 0 || (nk == 8 && (n + k) % 4 == 0)) begin
        m = k - 1;
      end
    end
    c.key.look = (m == 5);
    return c;
  endfunction

  function automatic jice_aes_rctl_tab_t jice_aes_rctl_table();
    jice_aes_rctl_tab_t t;
    for (int unsigned s = 0; s < 3; s++) begin
      for (int unsigned r = 0; r < 16; r++) begin
        t[s][r] = jice_aes_rctl_const(4 + 2 * s, r);
      end
    end
    return t;
  endfunction

  localparam jice_aes_rctl_tab_t AesRctlTable = jice_aes_rctl_table();

  // Elaboration check: the next SubWord input is always w[n+3] or w[n+5] (never w[n+4], w[n+6])
  function automatic bit jice_aes_rctl_ok();
    bit ok;
    ok = 1'b1;
    for (int unsigned s = 0; s < 3; s++) begin
      for (int unsigned r = 1; r <= 4 + 2 * s + 6; r++) begin
        for (int unsigned k = 4; k < 8; k++) begin
          if ((((4 + 2 * s) + 4 * (r - 1) + k) % (4 + 2 * s) == 0) && (k == 5 || k == 7)) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Round control of a block: AND-OR over the configured sizes (size_oh from jice_aes_size_oh)
  function automatic jice_aes_rctl_t jice_aes_rctl(logic [2:0] size_oh,
                                                   logic [AesRoundWidth-1:0] round);
    /* verilator no_inline_task */
    jice_aes_rctl_t c;
    c = '0;
    for (int unsigned s = 0; s < 3; s++) begin
      if (size_oh[s]) begin
        c = c | AesRctlTable[s][round];
      end
    end
    return c;
  endfunction

  function automatic logic [31:0] jice_aes_sub_word_rot(logic [31:0] sw, logic rot,
                                                        logic [7:0] rcon);
    return rot ? ({sw[23:0], sw[31:24]} ^ {rcon, 24'h0}) : sw;
  endfunction

  typedef struct packed {
    jice_aes_win_t key_win;      // window after the round: w[n+3] at word 0
    logic [31:0]   sub_word_in;  // SubWord input of the next round
    logic [127:0]  rk;           // round key w[4r..4r+3], block order
  } jice_aes_kstep_t;

  // Fourth-stage key step. new[k] = w[n+k] = w[n+k-Nk] ^ t_k with t_k the SubWord term or
  // w[n+k-1]. The round key is w[4r..4r+3] = words 12-Nk..15-Nk of {w[n-8..n-1], new[0..3]}.
  function automatic jice_aes_kstep_t jice_aes_key_step(jice_aes_win_t win, logic [31:0] sw,
                                                        logic [2:0] size_oh, jice_aes_kctl_t c);
    /* verilator no_inline_task */
    jice_aes_kstep_t o;
    logic [3:0][31:0] nw;
    logic [31:0] sub_word_term;
    logic [31:0] prev;
    logic [31:0] base;
    logic [3:0][31:0] rkw;
    sub_word_term = jice_aes_sub_word_rot(sw, c.rot, c.rcon);
    for (int unsigned k = 0; k < 4; k++) begin
      prev  = (k == 0) ? win[0] : nw[k-1];
      base  = ({32{size_oh[0]}} & win[3-k]) | ({32{size_oh[1]}} & win[5-k])
            | ({32{size_oh[2]}} & win[7-k]);
      nw[k] = base ^ (c.sw_sel[k] ? sub_word_term : prev);
    end
    for (int unsigned a = 0; a < 8; a++) begin
      o.key_win[a] = (a < 4) ? nw[3-a] : win[a-4];
    end
    // w[n+4] = w[n-2] ^ w[n+3] and w[n+5] = w[n-1] ^ w[n+4] (AES-192 only)
    o.sub_word_in = c.look ? (win[1] ^ win[0] ^ nw[3]) : nw[3];
    for (int unsigned q = 0; q < 4; q++) begin
      rkw[q] = ({32{size_oh[0]}} & nw[q]) | ({32{size_oh[2]}} & win[3-q]);
      if (q < 2) begin
        rkw[q] = rkw[q] | ({32{size_oh[1]}} & win[1-q]);
      end else begin
        rkw[q] = rkw[q] | ({32{size_oh[1]}} & nw[q-2]);
      end
    end
    o.rk = {rkw[0], rkw[1], rkw[2], rkw[3]};
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State between rounds
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [127:0]   data;         // block order
    jice_aes_win_t  key_win;      // key-schedule window
    logic [31:0]    sub_word_in;  // SubWord input of the round
    jice_key_size_e size;
  } jice_aes_rstate_t;

  // Input of round 1: the initial AddRoundKey (w[0..3] = key[255:128] for every size) is folded
  // into the first S-box stage, and the key is right-aligned into the window.
  function automatic jice_aes_rstate_t jice_aes_init_state(jice_aes_op_t op, bit [2:0] key_sizes);
    /* verilator no_inline_task */
    jice_aes_rstate_t st;
    logic [2:0] oh;
    oh             = jice_aes_size_oh(op.key_size, key_sizes);
    st.data        = op.ctr ^ op.key[255:128];
    st.key_win     = ({256{oh[0]}} & {128'h0, op.key[255:128]})
                   | ({256{oh[1]}} & {64'h0, op.key[255:64]}) | ({256{oh[2]}} & op.key);
    st.sub_word_in = st.key_win[0];
    st.size        = op.key_size;
    return st;
  endfunction

endpackage : jice_aes_pkg
