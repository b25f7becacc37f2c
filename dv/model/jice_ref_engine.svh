// Job model of the engine (programming model): reads one descriptor and the buffers it names
// from a memory, and predicts status, detail, output, tag and completion record. The memory is
// not changed; jice_ref_result::apply() writes the expected results into an image. Layouts,
// codes and limits are those of jice_ref_spec.
//
// When several errors apply, the first in the order of the programming model ("Status codes")
// is reported:
//   1. descriptor fetch error (ST_DESC_RD_ERR; the cookie field of the record is zero)
//   2. descriptor fields (ST_MALFORMED), details in ascending code: 1 reserved bit (word 0 bits
//      15:12, 23:21, 31; word 1 bits 63:32; word 7 when IV_LEN > 16), 2 IV_LEN outside 1..64,
//      3 TAG_LEN not 4, 8, 12..16, 4 CTX not below NumContexts, 5 GMAC with TEXT_LEN, 6 a used
//      pointer with bits at or above AddrWidth (AAD when AAD_LEN > 0, text and output when
//      TEXT_LEN > 0, tag always, IV when IV_LEN > 16), 7 a list pointer not 16-byte aligned
//      (gather form)
//   3. lists (gather form), AAD then text then output, entries in order, and within an entry:
//      a read error gives ST_RD_ERR; a ninth entry, a zero length or a length sum past the
//      field gives detail 7; then an entry pointer with bits at or above AddrWidth gives detail
//      6; reserved bytes of entries are ignored
//   4. an uncorrectable ECC error in the context's key word (ST_CTX_ERR; the context store
//      specification, "ECC", answers the read with a zero record flagged ecc_error; taken
//      here before the key check, as the inline port's CTX_ERR comes before NO_KEY), else a
//      context without a key (ST_NO_KEY)
//   5. usage policy of the context forbids the job (ST_POLICY, jice_ref_spec::policy_allows:
//      look-aside use, the queue's bit, the direction, text on a gmac_only context); the job
//      does no crypto work
//   6. read error on the IV, AAD, text or expected tag (ST_RD_ERR)
//   7. write error on the output or the tag (ST_WR_ERR)
//   8. decryption tag mismatch (ST_AUTH_FAIL)
// GMAC jobs compute and write the tag whatever DIR says. A job with empty text and no GMAC bit
// is a GCM job on empty text: encryption writes the tag, decryption checks it. A GCM or GMAC job
// on a context whose key serves CMAC only ends with ST_POLICY (step 5).
//
// An AES-CMAC job (CMAC bit) takes the text as its message (compact pointer or gather list,
// 0 to 65,535 bytes), writes no output, and writes its MAC of TAG_LEN bytes at the tag pointer
// (generate, DIR 0) or reads the expected MAC there and ends with ST_AUTH_FAIL on a mismatch
// (verify, DIR 1). Its checks, in the same order: descriptor fetch; fields in ascending code
// (1 reserved bit, 4 CTX, 6 a used pointer with bits at or above AddrWidth: the text with
// TEXT_LEN, the tag always, 7 the text list not aligned, 8 AAD_LEN not zero, 9 IV_LEN not zero,
// 10 TAG_LEN 0 or over 16, 11 the GMAC bit); the text list; context error and key; usage policy
// (jice_ref_spec::cmac_policy_allows); read error on the text or the expected MAC; write error
// on the MAC; verify mismatch.
class jice_ref_engine;

  jice_ref_cfg       cfg;
  jice_ref_mem       mem;
  jice_ref_ctx_table ctxs;

  function new(jice_ref_cfg cfg_i, jice_ref_mem mem_i, jice_ref_ctx_table ctxs_i);
    cfg  = cfg_i;
    mem  = mem_i;
    ctxs = ctxs_i;
  endfunction

  // Field checks of the descriptor; MAL_NONE when every field is legal
  function jice_ref_spec::detail_e check_fields(jice_ref_desc d);
    bit iv_ptr;
    bit bad_ptr;
    bit bad_list;
    iv_ptr = int'(d.iv_len) > jice_ref_spec::IvInlineBytes;
    if ((d.w0_rsv & jice_ref_spec::W0Reserved) != 0 || d.w1_rsv != 0) begin
      return jice_ref_spec::MAL_RESERVED;
    end
    if (iv_ptr && d.w7 != 0) return jice_ref_spec::MAL_RESERVED;
    if (int'(d.iv_len) < jice_ref_spec::IvMinBytes) return jice_ref_spec::MAL_IV_LEN;
    if (int'(d.iv_len) > jice_ref_spec::IvMaxBytes) return jice_ref_spec::MAL_IV_LEN;
    if (!jice_ref_spec::tag_len_ok(int'(d.tag_len))) return jice_ref_spec::MAL_TAG_LEN;
    if (int'(d.ctx) >= cfg.num_contexts) return jice_ref_spec::MAL_CTX;
    if (d.gmac && d.text_len != 0) return jice_ref_spec::MAL_GMAC_TEXT;
    // pointers in use: AAD with AAD_LEN, text and output with TEXT_LEN, the tag always, the IV
    // past the inline field
    bad_ptr = !cfg.addr_ok(d.tag_ptr);
    if (d.aad_len != 0) bad_ptr |= !cfg.addr_ok(d.aad_ptr);
    if (d.text_len != 0) bad_ptr |= !cfg.addr_ok(d.text_ptr) || !cfg.addr_ok(d.out_ptr);
    if (iv_ptr) bad_ptr |= !cfg.addr_ok(d.w6);
    if (bad_ptr) return jice_ref_spec::MAL_ADDR;
    bad_list = 1'b0;
    if (d.gather && d.aad_len != 0) bad_list |= !list_aligned(d.aad_ptr);
    if (d.gather && d.text_len != 0) begin
      bad_list |= !list_aligned(d.text_ptr) || !list_aligned(d.out_ptr);
    end
    if (bad_list) return jice_ref_spec::MAL_LIST;
    return jice_ref_spec::MAL_NONE;
  endfunction

  // Field checks of a CMAC descriptor; MAL_NONE when every field is legal
  function jice_ref_spec::detail_e check_fields_cmac(jice_ref_desc d);
    bit bad_ptr;
    if ((d.w0_rsv & jice_ref_spec::W0Reserved) != 0 || d.w1_rsv != 0) begin
      return jice_ref_spec::MAL_RESERVED;
    end
    if (int'(d.ctx) >= cfg.num_contexts) return jice_ref_spec::MAL_CTX;
    bad_ptr = !cfg.addr_ok(d.tag_ptr);
    if (d.text_len != 0) bad_ptr |= !cfg.addr_ok(d.text_ptr);
    if (bad_ptr) return jice_ref_spec::MAL_ADDR;
    if (d.gather && d.text_len != 0 && !list_aligned(d.text_ptr)) return jice_ref_spec::MAL_LIST;
    if (d.aad_len != 0) return jice_ref_spec::MAL_CMAC_AAD;
    if (d.iv_len != 0) return jice_ref_spec::MAL_CMAC_IV;
    if (int'(d.tag_len) < jice_ref_spec::MacMinBytes) return jice_ref_spec::MAL_MAC_LEN;
    if (int'(d.tag_len) > jice_ref_spec::MacMaxBytes) return jice_ref_spec::MAL_MAC_LEN;
    if (d.gmac) return jice_ref_spec::MAL_CMAC_GMAC;
    return jice_ref_spec::MAL_NONE;
  endfunction

  // The rest of a CMAC job after its descriptor was read into r and d
  function void run_cmac(jice_ref_desc d, bit [7:0] qid, jice_ref_result r);
    jice_ref_spec::status_e st;
    jice_ref_spec::detail_e det;
    longint unsigned text_a[$];
    int unsigned text_l[$];
    jice_ref_bytes_t msg;
    jice_ref_bytes_t exp_mac;
    bit err;
    bit rd_fail;
    jice_ref_cmac c;
    det = check_fields_cmac(d);
    if (det != jice_ref_spec::MAL_NONE) begin
      r.status = jice_ref_spec::ST_MALFORMED;
      r.detail = det;
      return;
    end
    st = buffer_segs(d.gather, d.text_ptr, 32'(d.text_len), det, text_a, text_l);
    if (st != jice_ref_spec::ST_OK) begin
      r.status = st;
      r.detail = det;
      return;
    end
    if (ctxs.ctx_err[d.ctx]) begin
      r.status = jice_ref_spec::ST_CTX_ERR;
      return;
    end
    if (!ctxs.installed[d.ctx]) begin
      r.status = jice_ref_spec::ST_NO_KEY;
      return;
    end
    if (!jice_ref_spec::cmac_policy_allows(
        ctxs.policy[d.ctx], ctxs.mode_use[d.ctx], int'(qid), d.dir
      )) begin
      r.status = jice_ref_spec::ST_POLICY;
      return;
    end
    msg     = read_segs(text_a, text_l, err);
    rd_fail = err;
    if (d.dir) begin
      rd_fail |= mem.rd_err(d.tag_ptr, 64'(d.tag_len));
      exp_mac = mem.read_bytes(d.tag_ptr, 32'(d.tag_len));
    end
    if (rd_fail) begin
      r.status = jice_ref_spec::ST_RD_ERR;
      return;
    end
    c = jice_ref_cmac::get(ctxs.key[d.ctx], ctxs.key_size[d.ctx]);
    r.tag_bytes = c.gen_mac(msg, 32'(d.tag_len));
    if (!d.dir && mem.wr_err(d.tag_ptr, 64'(d.tag_len))) begin
      r.status = jice_ref_spec::ST_WR_ERR;
      return;
    end
    r.out_defined = 1'b1;  // no output segments: nothing to find
    if (d.dir && !jice_ref_util::bytes_equal(r.tag_bytes, exp_mac)) begin
      r.status = jice_ref_spec::ST_AUTH_FAIL;
      return;
    end
    r.tag_write = !d.dir;
  endfunction

  static function bit list_aligned(bit [63:0] ptr);
    return (ptr % jice_ref_spec::ListAlignBytes) == 0;
  endfunction

  // Read one gather or scatter list of total bytes at addr into segments
  function jice_ref_spec::status_e read_list(
    longint unsigned addr, int unsigned total, output jice_ref_spec::detail_e detail,
    output longint unsigned seg_addr[$], output int unsigned seg_len[$]);
    int unsigned     sum;
    longint unsigned entry;
    longint unsigned ptr;
    int unsigned     len;
    detail = jice_ref_spec::MAL_NONE;
    seg_addr.delete();
    seg_len.delete();
    sum = 0;
    for (int unsigned e = 0; sum < total; e++) begin
      entry = addr + jice_ref_spec::ListEntryBytes * e;
      if (e == jice_ref_spec::MaxListEntries) begin
        detail = jice_ref_spec::MAL_LIST;
        return jice_ref_spec::ST_MALFORMED;
      end
      if (mem.rd_err(entry, 64'(jice_ref_spec::ListEntryBytes))) return jice_ref_spec::ST_RD_ERR;
      ptr = mem.read_u64(entry + jice_ref_spec::ListPtrOffset);
      len = int'(mem.read_u64(entry + jice_ref_spec::ListLenOffset) & jice_ref_spec::ListLenMask);
      // the length checks of an entry come before its pointer check
      if (len == 0 || sum + len > total) begin
        detail = jice_ref_spec::MAL_LIST;
        return jice_ref_spec::ST_MALFORMED;
      end
      if (!cfg.addr_ok(ptr)) begin
        detail = jice_ref_spec::MAL_ADDR;
        return jice_ref_spec::ST_MALFORMED;
      end
      seg_addr.push_back(ptr);
      seg_len.push_back(len);
      sum += len;
    end
    return jice_ref_spec::ST_OK;
  endfunction

  // Segments of one buffer in compact or gather form
  function jice_ref_spec::status_e buffer_segs(
    bit gather, longint unsigned ptr, int unsigned total, output jice_ref_spec::detail_e detail,
    output longint unsigned seg_addr[$], output int unsigned seg_len[$]);
    detail = jice_ref_spec::MAL_NONE;
    seg_addr.delete();
    seg_len.delete();
    if (total == 0) return jice_ref_spec::ST_OK;
    if (gather) return read_list(ptr, total, detail, seg_addr, seg_len);
    seg_addr.push_back(ptr);
    seg_len.push_back(total);
    return jice_ref_spec::ST_OK;
  endfunction

  // Bytes of a segment list; err set when any segment read fails
  function jice_ref_bytes_t read_segs(const ref longint unsigned seg_addr[$],
                                      const ref int unsigned seg_len[$], output bit err);
    jice_ref_bytes_t b;
    err = 1'b0;
    foreach (seg_addr[s]) begin
      if (mem.rd_err(seg_addr[s], 64'(seg_len[s]))) err = 1'b1;
      b = {b, mem.read_bytes(seg_addr[s], seg_len[s])};
    end
    return b;
  endfunction

  // The job of the descriptor at desc_addr, whose completion goes to cpl_addr
  function jice_ref_result run_job(bit [7:0] qid, bit [15:0] idx, longint unsigned desc_addr,
                                   longint unsigned cpl_addr);
    jice_ref_result  r;
    jice_ref_desc    d;
    jice_ref_bytes_t db;
    jice_ref_spec::status_e st;
    jice_ref_spec::detail_e det;
    longint unsigned aad_a[$], text_a[$], out_a[$];
    int unsigned aad_l[$];
    int unsigned text_l[$];
    int unsigned out_l[$];
    jice_ref_bytes_t iv;
    jice_ref_bytes_t aad;
    jice_ref_bytes_t text;
    jice_ref_bytes_t exp_tag;
    bit              err;
    bit              rd_fail;
    bit              match;
    jice_ref_gcm     g;

    r          = new();
    r.qid      = qid;
    r.idx      = idx;
    r.cpl_addr = cpl_addr;
    r.cpl_err  = mem.wr_err(cpl_addr, 64'(jice_ref_spec::CplBytes));
    if (mem.rd_err(desc_addr, 64'(jice_ref_spec::DescBytes))) begin
      r.status = jice_ref_spec::ST_DESC_RD_ERR;
      r.cookie = '0;
      return r;
    end
    db = mem.read_bytes(desc_addr, jice_ref_spec::DescBytes);
    d  = new();
    d.from_bytes(db);
    r.cookie   = d.cookie;
    r.irq      = d.irq;
    r.tag_addr = d.tag_ptr;
    if (d.cmac) begin
      run_cmac(d, qid, r);
      return r;
    end

    det = check_fields(d);
    if (det != jice_ref_spec::MAL_NONE) begin
      r.status = jice_ref_spec::ST_MALFORMED;
      r.detail = det;
      return r;
    end

    st = buffer_segs(d.gather, d.aad_ptr, 32'(d.aad_len), det, aad_a, aad_l);
    if (st == jice_ref_spec::ST_OK) begin
      st = buffer_segs(d.gather, d.text_ptr, 32'(d.text_len), det, text_a, text_l);
    end
    if (st == jice_ref_spec::ST_OK) begin
      st = buffer_segs(d.gather, d.out_ptr, 32'(d.text_len), det, out_a, out_l);
    end
    if (st != jice_ref_spec::ST_OK) begin
      r.status = st;
      r.detail = det;
      return r;
    end

    if (ctxs.ctx_err[d.ctx]) begin
      r.status = jice_ref_spec::ST_CTX_ERR;
      return r;
    end
    if (!ctxs.installed[d.ctx]) begin
      r.status = jice_ref_spec::ST_NO_KEY;
      return r;
    end

    if (ctxs.mode_use[d.ctx].deny_gcm || !jice_ref_spec::policy_allows(
        ctxs.policy[d.ctx], int'(qid), d.dir, d.gmac, 32'(d.text_len)
      )) begin
      r.status = jice_ref_spec::ST_POLICY;
      return r;
    end

    rd_fail = 1'b0;
    if (int'(d.iv_len) > jice_ref_spec::IvInlineBytes) begin
      rd_fail |= mem.rd_err(d.w6, 64'(d.iv_len));
      iv = mem.read_bytes(d.w6, 32'(d.iv_len));
    end else begin
      iv = d.iv_inline();
    end
    aad = read_segs(aad_a, aad_l, err);
    rd_fail |= err;
    text = read_segs(text_a, text_l, err);
    rd_fail |= err;
    if (d.dir && !d.gmac) begin
      rd_fail |= mem.rd_err(d.tag_ptr, 64'(d.tag_len));
      exp_tag = mem.read_bytes(d.tag_ptr, 32'(d.tag_len));
    end
    if (rd_fail) begin
      r.status = jice_ref_spec::ST_RD_ERR;
      return r;
    end

    g = jice_ref_gcm::get(ctxs.key[d.ctx], ctxs.key_size[d.ctx]);
    if (d.dir && !d.gmac) begin
      match       = g.decrypt(iv, aad, text, exp_tag, r.out_bytes);
      r.tag_bytes = jice_ref_util::block_bytes(g.last_tag, 32'(d.tag_len));
    end else begin
      g.encrypt(iv, aad, text, 32'(d.tag_len), r.out_bytes, r.tag_bytes);
      match = 1'b1;
    end
    r.out_addr = out_a;
    r.out_len  = out_l;

    err = 1'b0;
    foreach (out_a[s]) err |= mem.wr_err(out_a[s], 64'(out_l[s]));
    r.out_wr_err = err;
    if (!d.dir || d.gmac) err |= mem.wr_err(d.tag_ptr, 64'(d.tag_len));
    if (err) begin
      r.status = jice_ref_spec::ST_WR_ERR;
      return r;
    end
    r.out_defined = 1'b1;
    if (!match) begin
      r.status = jice_ref_spec::ST_AUTH_FAIL;
      return r;
    end
    r.tag_write = !d.dir || d.gmac;
    return r;
  endfunction

  // The job of descriptor index idx of a ring (programming model, "Rings and doorbells")
  function jice_ref_result run_ring(bit [7:0] qid, bit [15:0] idx, longint unsigned dbase,
                                    longint unsigned cbase, int unsigned ring_log2);
    longint unsigned slot;
    slot = longint'(idx) & ((64'd1 << ring_log2) - 1);
    return run_job(
      qid, idx, dbase + slot * jice_ref_spec::DescBytes, cbase + slot * jice_ref_spec::CplBytes
    );
  endfunction

endclass : jice_ref_engine
