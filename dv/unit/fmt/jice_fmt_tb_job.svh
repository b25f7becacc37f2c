// One job of the formatter unit test and the items the formatter must make of it.
//
// A GCM job (96-bit IV in the descriptor, AAD and text of a few blocks, any legal tag length) or
// an AES-CMAC job (message as text, MAC length 1..16, generate or verify), or a job that the
// scheduler ended (ST_MALFORMED: one END item). The expected items follow the formatter
// specification ("Item contract", "Item sequences") and, for CMAC, the programming model
// ("AES-CMAC jobs", NIST SP 800-38B, section 6.2): blocks M_1..M_n in block order, the last one
// XORed with K1 (complete) or padded with 0x80 and zeros and XORed with K2, K1 and K2 derived
// from L = E(K, 0^128) by the specification's doubling step; n = 1 for the empty message. The
// status is the scheduler's, else ST_NO_KEY, ST_POLICY (jice_ref_spec::policy_allows), else
// ST_OK, and ST_RD_ERR from the block holding a read error on.
class jice_fmt_tb_job;

  typedef struct {
    jice_item_kind_e kind;
    bit [127:0]      data;
    bit              check_data;
    int unsigned     nbytes;
    bit              check_nbytes;
    bit              hash_first;
    bit              hash_last;
    bit              job_last;
    jice_status_e    status;
  } exp_item_t;

  int unsigned id;
  bit sched_err;  // ST_MALFORMED from the scheduler
  bit cmac;
  bit dir;  // GCM: 1 decrypt; CMAC: 1 verify
  bit gmac;
  int unsigned qid;
  int unsigned ctx;
  int unsigned aad_len;
  int unsigned text_len;  // CMAC: message bytes
  int unsigned tag_len;  // CMAC: MAC bytes
  bit [95:0] iv;
  bit [7:0] aad[];
  bit [7:0] text[];
  bit [7:0] tag[];  // expected tag or MAC of a verify
  longint unsigned aad_ptr;
  longint unsigned text_ptr;
  longint unsigned tag_ptr;
  int err_blk = -1;  // text block whose read carries an error (-1: none)
  bit has_mac_ref;  // a MAC of a published example to compare with
  bit [127:0] mac_ref;

  function new(int unsigned id_i);
    id = id_i;
  endfunction

  function bit verify();
    return dir && !gmac;
  endfunction

  function int unsigned text_blocks();
    return (text_len + 15) / 16;
  endfunction

  // Block i of a byte string in block order (byte 0 at bits 127:120), zero past its end
  static function bit [127:0] block_of(const ref bit [7:0] b[], input int unsigned i);
    bit [127:0] v;
    v = '0;
    for (int unsigned j = 0; j < 16; j++) begin
      if (16 * i + j < b.size()) v[127-8*j-:8] = b[16*i+j];
    end
    return v;
  endfunction

  static function int unsigned bytes_in(int unsigned len, int unsigned i);
    return (len - 16 * i >= 16) ? 16 : (len - 16 * i);
  endfunction

  // Status from the context, before any read error
  function jice_status_e base_status(bit installed, jice_ref_spec::policy_t pol);
    if (sched_err) return ST_MALFORMED;
    if (!installed) return ST_NO_KEY;
    if (!jice_ref_spec::policy_allows(pol, qid, dir, gmac, text_len, cmac)) return ST_POLICY;
    return ST_OK;
  endfunction

  function void expect_items(bit installed, jice_ref_spec::policy_t pol, bit [127:0] l,
                             ref exp_item_t q[$]);
    exp_item_t e;
    jice_status_e s0;
    bit usable;
    bit [127:0] k1;
    bit [127:0] k2;
    int unsigned n;
    int unsigned lo;
    s0 = base_status(installed, pol);
    usable = (s0 == ST_OK);
    q.delete();
    e = '{
      kind: ITEM_END,
      data: '0,
      check_data: 1'b0,
      nbytes: 0,
      check_nbytes: 1'b0,
      hash_first: 1'b0,
      hash_last: 1'b0,
      job_last: 1'b0,
      status: s0
    };
    if (sched_err) begin
      e.job_last = 1'b1;
      q.push_back(e);
      return;
    end
    if (cmac) begin
      k1 = jice_ref_spec::cmac_subkey_step(l);
      k2 = jice_ref_spec::cmac_subkey_step(k1);
      n  = (text_len == 0) ? 1 : text_blocks();
      for (int unsigned i = 0; i < n; i++) begin
        e.kind = ITEM_CMAC;
        e.data = block_of(text, i);
        e.nbytes = (text_len == 0) ? 0 : bytes_in(text_len, i);
        e.check_nbytes = 1'b1;
        e.hash_first = (i == 0);
        e.hash_last = (i == n - 1);
        e.job_last = (i == n - 1) && !verify();
        if (e.hash_last) begin
          lo = text_len % 16;
          if (text_len != 0 && lo == 0) begin
            e.data ^= k1;
          end else begin
            e.data[127-8*lo-:8] = 8'h80;
            e.data ^= k2;
          end
        end
        e.check_data = usable;
        if (s0 == ST_OK && err_blk >= 0 && i >= err_blk) e.status = ST_RD_ERR;
        q.push_back(e);
      end
    end else begin
      e.kind = ITEM_J0;
      q.push_back(e);
      for (int unsigned i = 0; i < (aad_len + 15) / 16; i++) begin
        e.kind = ITEM_AAD;
        e.data = block_of(aad, i);
        e.check_data = 1'b1;
        e.nbytes = bytes_in(aad_len, i);
        e.check_nbytes = 1'b1;
        e.hash_first = (i == 0);
        q.push_back(e);
      end
      for (int unsigned i = 0; i < text_blocks(); i++) begin
        e.kind = ITEM_TEXT;
        e.data = block_of(text, i);
        e.check_data = 1'b1;
        e.nbytes = bytes_in(text_len, i);
        e.check_nbytes = 1'b1;
        e.hash_first = (i == 0) && (aad_len == 0);
        if (s0 == ST_OK && err_blk >= 0 && i >= err_blk) e.status = ST_RD_ERR;
        q.push_back(e);
      end
      e.kind = ITEM_LEN;
      e.data = {64'(aad_len) * 64'd8, 64'(text_len) * 64'd8};
      e.check_data = 1'b1;
      e.check_nbytes = 1'b0;
      e.hash_first = (aad_len == 0) && (text_len == 0);
      e.hash_last = 1'b1;
      e.job_last = !verify();
      q.push_back(e);
    end
    if (verify()) begin
      e.kind = ITEM_TAG;
      e.data = block_of(tag, 0);
      e.check_data = 1'b1;
      e.nbytes = tag_len;
      e.check_nbytes = 1'b1;
      e.hash_first = 1'b0;
      e.hash_last = 1'b0;
      e.job_last = 1'b1;
      q.push_back(e);
    end
  endfunction

  // The MAC of NIST SP 800-38B, section 6.2, of the message (the full block C_n)
  function bit [127:0] mac_spec(jice_ref_aes aes);
    bit [127:0] k1;
    bit [127:0] k2;
    bit [127:0] c;
    bit [127:0] m;
    int unsigned n;
    int unsigned lo;
    k1 = jice_ref_spec::cmac_subkey_step(aes.encrypt('0));
    k2 = jice_ref_spec::cmac_subkey_step(k1);
    n  = (text_len == 0) ? 1 : text_blocks();
    lo = text_len % 16;
    c  = '0;
    for (int unsigned i = 0; i < n; i++) begin
      m = block_of(text, i);
      if (i == n - 1) begin
        if (text_len != 0 && lo == 0) begin
          m ^= k1;
        end else begin
          m[127-8*lo-:8] = 8'h80;
          m ^= k2;
        end
      end
      c = aes.encrypt(c ^ m);
    end
    return c;
  endfunction

  function string describe();
    string kind;
    if (cmac) kind = dir ? "CMAC verify" : "CMAC generate";
    else if (gmac) kind = "GMAC";
    else kind = dir ? "GCM decrypt" : "GCM encrypt";
    if (sched_err) kind = {"malformed ", kind};
    return $sformatf(
      "job %0d (%s, ctx %0d, queue %0d, AAD %0d, text %0d, tag %0d, err blk %0d)",
      id,
      kind,
      ctx,
      qid,
      aad_len,
      text_len,
      tag_len,
      err_blk
    );
  endfunction

endclass : jice_fmt_tb_job
