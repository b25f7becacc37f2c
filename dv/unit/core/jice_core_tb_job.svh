// One job of the crypto-core unit test: a look-aside job or an inline frame as its sender gives
// it to the core (item contract of doc/core.rst, "Tag unit", and doc/fmt.rst, "Item contract";
// inline frames as doc/inline.rst, "Interfaces", maps them: J0 on the frame's first hash slot,
// the received ICV beside a validated frame's LEN, no J0 or TAG item), with the expected output
// blocks and
// result. The crypto comes from the reference model (jice_ref_gcm: J0, GCTR, GHASH, the tag),
// never from the design. Blocks are in block order (byte 0 at [127:120]); output blocks and tags
// are returned in bus order (byte 0 at [7:0]).
class jice_core_tb_job;

  int unsigned stream;  // 0 look-aside, 1 inline
  string desc;
  jice_item_t items[$];
  jice_aes_op_t ops[$];
  bit j0s[$];  // inline: J0 on the slot
  bit [127:0] icvs[$];  // inline: ICV beside LEN
  bit has_hash;  // every job but a single END item
  jice_hpow_t hpow;
  bit hpow_done;  // the H powers were taken by the core
  jice_oblk_t exp_oblk[$];
  jice_jres_t exp_res;
  int unsigned first_hash;  // index of the first hash item
  int unsigned len_idx;  // index of the LEN item
  int unsigned n_hash;  // hash blocks
  // cycles recorded by the test
  longint len_taken;
  longint res_valid;
  // percent of the random look-aside jobs that are AES-CMAC jobs
  static int unsigned cmac_pct = 0;
  bit is_cmac;  // an AES-CMAC job (no H powers)
  bit tag_claimed;  // CMAC: its job tag is free of older jobs (formatter's rule)

  function new(int unsigned stream_i);
    stream    = stream_i;
    has_hash  = 1'b0;
    hpow      = '0;
    hpow_done = 1'b0;
    is_cmac   = 1'b0;
    tag_claimed = 1'b0;
    len_taken = -1;
    res_valid = -1;
    exp_res   = '0;
  endfunction

  // Bus order of a block-order block
  static function bit [127:0] bus_order(bit [127:0] blk);
    bit [127:0] y;
    for (int unsigned i = 0; i < 16; i++) y[8*i+:8] = blk[127-8*i-:8];
    return y;
  endfunction

  static function jice_ref_bytes_t rand_bytes(int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'($urandom()));
    return b;
  endfunction

  static function jice_key_size_e rand_key_size();
    jice_key_size_e sizes[$];
    if (SpecAesKeySizes[0]) sizes.push_back(KEY_128);
    if (SpecAesKeySizes[1]) sizes.push_back(KEY_192);
    if (SpecAesKeySizes[2]) sizes.push_back(KEY_256);
    return sizes[$urandom_range(sizes.size()-1, 0)];
  endfunction

  static function bit [255:0] rand_key();
    bit [255:0] k;
    for (int unsigned i = 0; i < 8; i++) k[32*i+:32] = $urandom();
    return k;
  endfunction

  // Tag lengths of NIST SP 800-38D
  static function int unsigned rand_tag_len();
    int unsigned lens[7] = '{4, 8, 12, 13, 14, 15, 16};
    return lens[$urandom_range(6, 0)];
  endfunction

  // A job with crypto work. verify: decryption with the expected tag (forge: one bit of it
  // flipped); err: the status of item err_from and every later item (ST_OK: none); no_key: the
  // zeroized context (zero key and powers) with ST_NO_KEY on every item.
  function void build(int unsigned job, bit [255:0] key, jice_key_size_e key_size,
                      jice_ref_bytes_t iv, jice_ref_bytes_t aad, jice_ref_bytes_t text, bit verify,
                      int unsigned tag_len, bit forge, jice_status_e err, int unsigned err_from);
    jice_ref_gcm      g;
    jice_ref_hpow     hp;
    jice_ref_bytes_t  out;
    jice_ref_bytes_t  tag;
    jice_ref_bytes_t  dummy;
    jice_ref_blocks_t ab;
    jice_ref_blocks_t tb;
    bit [127:0]       j0;
    bit [127:0]       ctr;
    bit               mismatch;
    jice_item_t       it;
    jice_aes_op_t     op;
    jice_status_e     st;
    g  = jice_ref_gcm::get(key, jice_ref_spec::key_size_e'(key_size));
    hp = new(g.h, SpecGhashLanes);
    j0 = g.j0(iv);
    mismatch = 1'b0;
    if (!verify) begin
      g.encrypt(iv, aad, text, tag_len, out, tag);
    end else begin
      void'(g.decrypt(iv, aad, text, dummy, out));
      tag = jice_ref_util::block_bytes(g.last_tag, tag_len);
      if (forge) begin
        int unsigned b;
        b = $urandom_range(tag_len - 1, 0);
        tag[b] ^= 8'(1 << $urandom_range(7, 0));
        mismatch = 1'b1;
      end
    end
    has_hash = 1'b1;
    for (int unsigned i = 0; i < SpecGhashLanes; i++) hpow[i] = hp.pw[i];
    if (err == ST_NO_KEY) begin
      hpow = '0;
    end
    ab  = jice_ref_util::to_blocks(aad);
    tb  = jice_ref_util::to_blocks(text);
    ctr = j0;
    op.key      = (err == ST_NO_KEY) ? '0 : key;
    op.key_size = key_size;
    // J0
    it = '0;
    it.kind    = ITEM_J0;
    it.nbytes  = 5'd16;
    it.job     = job[$bits(it.job)-1:0];
    it.dir     = verify;
    it.tag_len = 5'(tag_len);
    it.detail  = MAL_NONE;
    op.ctr     = ctr;
    push(it, op, err, err_from);
    first_hash = items.size();
    // AAD
    foreach (ab[i]) begin
      it            = items[0];
      it.kind       = ITEM_AAD;
      it.data       = ab[i];
      it.nbytes     = 5'((aad.size() - 16 * i >= 16) ? 16 : aad.size() - 16 * i);
      it.hash_first = (i == 0);
      push(it, op, err, err_from);
    end
    // TEXT
    foreach (tb[i]) begin
      jice_oblk_t ob;
      bit [127:0] ob_blk;
      int unsigned nb;
      nb            = (text.size() - 16 * i >= 16) ? 16 : text.size() - 16 * i;
      ctr           = jice_ref_gcm::inc32(ctr);
      op.ctr        = ctr;
      it            = items[0];
      it.kind       = ITEM_TEXT;
      it.data       = tb[i];
      it.nbytes     = 5'(nb);
      it.hash_first = (ab.size() == 0) && (i == 0);
      it.text_last  = (i == tb.size() - 1);
      push(it, op, err, err_from);
      ob_blk = jice_ref_util::block_at(out, 16 * i);
      ob.data   = (items[items.size()-1].status == ST_OK) ? bus_order(ob_blk) : '0;
      ob.nbytes = 5'(nb);
      ob.last   = it.text_last;
      exp_oblk.push_back(ob);
    end
    // LEN
    it            = items[0];
    it.kind       = ITEM_LEN;
    it.data       = {64'(aad.size()) * 64'd8, 64'(text.size()) * 64'd8};
    it.nbytes     = 5'd16;
    it.hash_first = (ab.size() == 0) && (tb.size() == 0);
    it.hash_last  = 1'b1;
    it.job_last   = !verify;
    len_idx       = items.size();
    push(it, op, err, err_from);
    n_hash = ab.size() + tb.size() + 1;
    // TAG
    if (verify) begin
      it          = items[0];
      it.kind     = ITEM_TAG;
      it.data     = jice_ref_util::block_at(tag, 0);
      it.nbytes   = 5'(tag_len);
      it.job_last = 1'b1;
      push(it, op, err, err_from);
    end
    // Result: the status of the last item; a tag only for an encryption or GMAC job that ends OK
    st = items[items.size()-1].status;
    exp_res.job     = it.job;
    exp_res.detail  = MAL_NONE;
    exp_res.tag_len = 5'(tag_len);
    exp_res.status  = st;
    exp_res.tag     = '0;
    if (st == ST_OK && verify && mismatch) exp_res.status = ST_AUTH_FAIL;
    if (st == ST_OK && !verify) begin
      for (int unsigned i = 0; i < tag_len; i++) exp_res.tag[8*i+:8] = tag[i];
    end
    desc = $sformatf(
      "%s %s aad %0d text %0d tag %0d%s%s",
      stream ? "frame" : "job",
      verify ? "dec" : "enc",
      aad.size(),
      text.size(),
      tag_len,
      forge ? " forged" : "",
      (err != ST_OK) ? $sformatf(
        " %s@%0d", err.name(), err_from
      ) : ""
    );
  endfunction

  // Append an item with its status: err from item index err_from on
  function void push(jice_item_t it, jice_aes_op_t op, jice_status_e err, int unsigned err_from);
    it.status = ((err != ST_OK) && (items.size() >= err_from)) ? err : ST_OK;
    items.push_back(it);
    ops.push_back(op);
    j0s.push_back(1'b0);
    icvs.push_back('0);
  endfunction

  // Inline slots: the J0 item rides the frame's first hash item (its AES operand is J0's) and a
  // validated frame's TAG item becomes the ICV beside its LEN, which then ends the frame
  function void inline_slots();
    jice_aes_op_t j0_op;
    j0_op = ops[0];
    void'(items.pop_front());
    void'(ops.pop_front());
    void'(j0s.pop_front());
    void'(icvs.pop_front());
    first_hash--;
    len_idx--;
    j0s[first_hash] = 1'b1;
    ops[first_hash] = j0_op;
    if (items[items.size()-1].kind == ITEM_TAG) begin
      icvs[len_idx]           = items[items.size()-1].data;
      items[len_idx].job_last = 1'b1;
      void'(items.pop_back());
      void'(ops.pop_back());
      void'(j0s.pop_back());
      void'(icvs.pop_back());
    end
  endfunction

  // AES-CMAC of NIST SP 800-38B, written from the standard: subkeys K1, K2 by doubling
  // L = E(K, 0^128) with R_128 = 0x87 (section 6.1); the last block XOR K1 when complete, else
  // padded 10* and XOR K2; C_i = E(K, C_(i-1) XOR M_i), T = C_n (section 6.2)
  static function bit [127:0] cmac_dbl(bit [127:0] x);
    return {x[126:0], 1'b0} ^ (x[127] ? 128'h87 : 128'h0);
  endfunction

  // A CMAC job (CMAC chaining unit document, "Item contract"): one ITEM_CMAC item per message
  // block with the subkey applied to the last, and for a verify job an ITEM_TAG with the
  // expected MAC (forge: one bit flipped); err from item err_from on
  function void build_cmac(int unsigned job, bit [255:0] key, jice_key_size_e key_size,
                           jice_ref_bytes_t msg, bit verify, int unsigned mac_len, bit forge,
                           jice_status_e err, int unsigned err_from);
    jice_ref_aes  a;
    bit [127:0]   k1;
    bit [127:0]   k2;
    bit [127:0]   c;
    bit [127:0]   exp_mac;
    int unsigned  n;
    bit           complete;
    jice_item_t   it;
    jice_aes_op_t op;
    jice_status_e st;
    a  = new(jice_ref_aes::key_used(key, jice_ref_spec::key_size_e'(key_size)),
             jice_ref_spec::key_size_e'(key_size));
    k1 = cmac_dbl(a.encrypt('0));
    k2 = cmac_dbl(k1);
    n  = (msg.size() == 0) ? 1 : (msg.size() + 15) / 16;
    complete = (msg.size() != 0) && (msg.size() % 16 == 0);
    op.key      = key;
    op.key_size = key_size;
    op.ctr      = '0;
    c = '0;
    for (int unsigned i = 0; i < n; i++) begin
      bit [127:0] b;
      b = '0;
      for (int unsigned k = 0; k < 16; k++) begin
        if (16 * i + k < msg.size()) b[127-8*k-:8] = msg[16*i+k];
        else if (16 * i + k == msg.size()) b[127-8*k-:8] = 8'h80;
      end
      if (i == n - 1) b ^= complete ? k1 : k2;
      c = a.encrypt(c ^ b);
      it            = '0;
      it.kind       = ITEM_CMAC;
      it.data       = b;
      it.nbytes     = 5'd16;
      it.hash_first = (i == 0);
      it.hash_last  = (i == n - 1);
      it.job_last   = (i == n - 1) && !verify;
      it.job        = job[$bits(it.job)-1:0];
      it.dir        = verify;
      it.tag_len    = 5'(mac_len);
      it.detail     = MAL_NONE;
      push(it, op, err, err_from);
    end
    exp_mac = c;
    if (verify) begin
      it          = items[0];
      it.kind     = ITEM_TAG;
      it.data     = exp_mac;
      if (forge) begin
        int unsigned fb;
        fb = 8 * $urandom_range(mac_len - 1, 0) + $urandom_range(7, 0);
        it.data[127-fb] = !it.data[127-fb];
      end
      it.nbytes     = 5'(mac_len);
      it.hash_first = 1'b0;
      it.hash_last  = 1'b0;
      it.job_last   = 1'b1;
      push(it, op, err, err_from);
    end
    has_hash   = 1'b0;
    is_cmac    = 1'b1;
    first_hash = 0;
    len_idx    = n - 1;
    n_hash     = 0;
    st = items[items.size()-1].status;
    exp_res.job     = it.job;
    exp_res.detail  = MAL_NONE;
    exp_res.tag_len = 5'(mac_len);
    exp_res.status  = st;
    exp_res.tag     = '0;
    if (st == ST_OK && verify && forge) exp_res.status = ST_AUTH_FAIL;
    if (st == ST_OK && !verify) begin
      for (int unsigned i = 0; i < mac_len; i++) exp_res.tag[8*i+:8] = exp_mac[127-8*i-:8];
    end
    desc = $sformatf(
      "job CMAC %s msg %0d mac %0d%s%s",
      verify ? "verify" : "generate",
      msg.size(),
      mac_len,
      forge ? " forged" : "",
      (err != ST_OK) ? $sformatf(
        " %s@%0d", err.name(), err_from
      ) : ""
    );
  endfunction

  // A job that the scheduler ended (malformed or descriptor read error): one END item
  function void build_end(int unsigned job, jice_status_e st, jice_mal_e detail);
    jice_item_t   it;
    jice_aes_op_t op;
    it          = '0;
    it.kind     = ITEM_END;
    it.nbytes   = 5'd16;
    it.job      = job[$bits(it.job)-1:0];
    it.dir      = $urandom_range(1, 0);
    it.tag_len  = 5'(rand_tag_len());
    it.status   = st;
    it.detail   = detail;
    it.job_last = 1'b1;
    op          = '0;
    items.push_back(it);
    ops.push_back(op);
    has_hash        = 1'b0;
    first_hash      = 1;
    len_idx         = 1;
    exp_res.job     = it.job;
    exp_res.status  = st;
    exp_res.detail  = detail;
    exp_res.tag_len = it.tag_len;
    exp_res.tag     = '0;
    desc            = $sformatf("job END %s", st.name());
  endfunction

  // A random look-aside job with AAD and text of up to max_len bytes each
  static function jice_core_tb_job lookaside(int unsigned job, int unsigned max_len,
                                             int unsigned pct_err);
    jice_core_tb_job j;
    jice_ref_bytes_t iv;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t text;
    bit              gmac;
    bit              verify;
    jice_status_e    err;
    int unsigned     r;
    j = new(0);
    r = $urandom_range(99, 0);
    if (r < pct_err / 3) begin
      j.build_end(job, ($urandom_range(1, 0) != 0) ? ST_MALFORMED : ST_DESC_RD_ERR, ($urandom_range(
                  1, 0) != 0) ? MAL_TAG_LEN : MAL_LIST);
      return j;
    end
    if ($urandom_range(99, 0) < cmac_pct) begin
      bit v;
      int unsigned len;
      v   = ($urandom_range(1, 0) != 0);
      len = ($urandom_range(3, 0) == 0) ? $urandom_range(4 * max_len, 0) :
                                          $urandom_range(max_len, 0);
      err = (r < pct_err) ? ST_RD_ERR : ST_OK;
      j.build_cmac(job, rand_key(), rand_key_size(), rand_bytes(len), v, $urandom_range(16, 1),
                   v && ($urandom_range(3, 0) == 0), err, $urandom_range(len / 16 + 1, 0));
      return j;
    end
    err = ST_OK;
    if (r < pct_err) err = ($urandom_range(1, 0) != 0) ? ST_RD_ERR : ST_NO_KEY;
    iv     = rand_bytes(($urandom_range(3, 0) == 0) ? $urandom_range(64, 1) : 12);
    gmac   = ($urandom_range(7, 0) == 0);
    verify = !gmac && ($urandom_range(1, 0) != 0);
    aad    = rand_bytes($urandom_range(max_len, 0));
    text   = rand_bytes(gmac ? 0 : $urandom_range(max_len, 0));
    j.build(job, rand_key(), rand_key_size(), iv, aad, text, verify, rand_tag_len(),
            verify && ($urandom_range(3, 0) == 0), err, (err == ST_RD_ERR) ? $urandom_range(
            text.size() / 16 + aad.size() / 16 + 2, 0) : 0);
    return j;
  endfunction

  // A GMAC-only job with aad_len bytes of AAD (zero: an empty job of J0 and LEN only), 96-bit
  // IV, full tag: the shortest item sequences of the look-aside stream
  static function jice_core_tb_job short_job(int unsigned job, int unsigned aad_len);
    jice_core_tb_job j;
    jice_ref_bytes_t none;
    j = new(0);
    j.build(job, rand_key(), rand_key_size(), rand_bytes(12), rand_bytes(aad_len), none, 1'b0, 16,
            1'b0, ST_OK, 0);
    return j;
  endfunction

  // A random inline frame: 96-bit IV (SCI || PN), AAD of 20 to 64 bytes plus an offset, the
  // rest text, the full 16-byte tag; validate frames carry the received ICV (forged at random)
  static function jice_core_tb_job frame(int unsigned min_len, int unsigned max_len);
    jice_core_tb_job j;
    jice_ref_bytes_t iv;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t text;
    int unsigned     len;
    int unsigned     alen;
    bit              verify;
    j      = new(1);
    verify = ($urandom_range(1, 0) != 0);
    len    = $urandom_range(max_len, min_len);
    alen   = $urandom_range(64, 20);
    if ($urandom_range(3, 0) == 0) alen += $urandom_range(127, 0);
    if ($urandom_range(7, 0) == 0) alen = len;  // integrity only
    if (alen > len) alen = len;
    iv   = rand_bytes(12);
    aad  = rand_bytes(alen);
    text = rand_bytes(len - alen);
    j.build(0, rand_key(), rand_key_size(), iv, aad, text, verify, 16, verify && ($urandom_range(
            3, 0) == 0), ST_OK, 0);
    j.inline_slots();
    return j;
  endfunction

  // A protected inline frame with AES-256: aad_len header bytes (DA, SA, SecTAG), text_len data
  // bytes, 96-bit IV (SCI || PN), 16-byte ICV
  static function jice_core_tb_job frame_protect(int unsigned aad_len, int unsigned text_len);
    jice_core_tb_job j;
    j = new(1);
    j.build(0, rand_key(), KEY_256, rand_bytes(12), rand_bytes(aad_len), rand_bytes(text_len), 1'b0,
            16, 1'b0, ST_OK, 0);
    j.inline_slots();
    return j;
  endfunction

  // A look-aside AES-256 encryption with a 12-byte IV and a 16-byte tag
  static function jice_core_tb_job la_encrypt(int unsigned job, int unsigned aad_len,
                                              int unsigned text_len);
    jice_core_tb_job j;
    j = new(0);
    j.build(job, rand_key(), KEY_256, rand_bytes(12), rand_bytes(aad_len), rand_bytes(text_len),
            1'b0, 16, 1'b0, ST_OK, 0);
    return j;
  endfunction

endclass : jice_core_tb_job
