// Job model of the engine (programming model): reads one descriptor and the buffers it names
// from a memory, and predicts status, detail, output, tag and completion record. The memory is
// not changed; jice_ref_result::apply() writes the expected results into an image.
//
// The specification names the checks but not their precedence when several apply; the model
// takes the order in which the engine can find them:
//   1. descriptor fetch error (ST_DESC_RD_ERR)
//   2. descriptor fields (ST_MALFORMED), details in ascending code: 1 reserved bit (word 0 bits
//      15:12, 23:21, 31; word 1 bits 63:32; word 7 when IV_LEN > 16), 2 IV_LEN outside 1..64,
//      3 TAG_LEN not 4, 8, 12..16, 4 CTX not below NumContexts, 5 GMAC with TEXT_LEN, 6 a used
//      pointer above AddrWidth (AAD when AAD_LEN > 0, text and output when TEXT_LEN > 0, tag
//      always, IV when IV_LEN > 16), 7 a list pointer not 16-byte aligned (gather form)
//   3. lists (gather form), AAD then text then output, entries in order: a read error gives
//      ST_RD_ERR, a zero length or a ninth entry or a sum past the length gives detail 7, an
//      entry pointer above AddrWidth detail 6
//   4. context without a key (ST_NO_KEY)
//   5. read error on the IV, AAD, text or expected tag (ST_RD_ERR)
//   6. write error on the output or the tag (ST_WR_ERR)
//   7. decryption tag mismatch (ST_AUTH_FAIL)
// GMAC jobs compute and write the tag whatever DIR says. A job with empty text and no GMAC bit
// is a GCM job on empty text: encryption writes the tag, decryption checks it.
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
  function jice_mal_e check_fields(jice_ref_desc d);
    if ((d.w0_rsv & DescW0Reserved) != 0 || d.w1_rsv != 0 || (int'(d.iv_len) > IvInlineBytes
        && d.w7 != 0)) begin
      return MAL_RESERVED;
    end
    if (int'(d.iv_len) < IvMinBytes || int'(d.iv_len) > IvMaxBytes) return MAL_IV_LEN;
    if (!jice_tag_len_ok(d.tag_len)) return MAL_TAG_LEN;
    if (int'(d.ctx) >= cfg.num_contexts) return MAL_CTX;
    if (d.gmac && d.text_len != 0) return MAL_GMAC_TEXT;
    if ((d.aad_len != 0 && !cfg.addr_ok(
        d.aad_ptr
      )) || (d.text_len != 0 && (!cfg.addr_ok(
        d.text_ptr
      ) || !cfg.addr_ok(
        d.out_ptr
      ))) || !cfg.addr_ok(
        d.tag_ptr
      ) || (int'(d.iv_len) > IvInlineBytes && !cfg.addr_ok(
        d.w6
      ))) begin
      return MAL_ADDR;
    end
    if (d.gather && ((d.aad_len != 0 && d.aad_ptr[3:0] != 0) || (d.text_len != 0
        && (d.text_ptr[3:0] != 0 || d.out_ptr[3:0] != 0)))) begin
      return MAL_LIST;
    end
    return MAL_NONE;
  endfunction

  // Read one gather or scatter list of total bytes at addr into segments
  function jice_status_e read_list(longint unsigned addr, int unsigned total,
                                   output jice_mal_e detail, output longint unsigned seg_addr[$],
                                   output int unsigned seg_len[$]);
    int unsigned     sum;
    longint unsigned ptr;
    int unsigned     len;
    detail = MAL_NONE;
    seg_addr.delete();
    seg_len.delete();
    sum = 0;
    for (int unsigned e = 0; sum < total; e++) begin
      if (e == MaxListEntries) begin
        detail = MAL_LIST;
        return ST_MALFORMED;
      end
      if (mem.rd_err(addr + 16 * e, 64'(ListEntryBytes))) return ST_RD_ERR;
      ptr = mem.read_u64(addr + 16 * e);
      len = int'(mem.read_u64(addr + 16 * e + 8) & 64'hffff);
      if (len == 0) begin
        detail = MAL_LIST;
        return ST_MALFORMED;
      end
      if (!cfg.addr_ok(ptr)) begin
        detail = MAL_ADDR;
        return ST_MALFORMED;
      end
      seg_addr.push_back(ptr);
      seg_len.push_back(len);
      sum += len;
    end
    if (sum != total) begin
      detail = MAL_LIST;
      return ST_MALFORMED;
    end
    return ST_OK;
  endfunction

  // Segments of one buffer in compact or gather form
  function jice_status_e buffer_segs(bit gather, longint unsigned ptr, int unsigned total,
                                     output jice_mal_e detail, output longint unsigned seg_addr[$],
                                     output int unsigned seg_len[$]);
    detail = MAL_NONE;
    seg_addr.delete();
    seg_len.delete();
    if (total == 0) return ST_OK;
    if (gather) return read_list(ptr, total, detail, seg_addr, seg_len);
    seg_addr.push_back(ptr);
    seg_len.push_back(total);
    return ST_OK;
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
    jice_status_e    st;
    jice_mal_e       det;
    longint unsigned aad_a[$], text_a[$], out_a[$];
    int unsigned aad_l[$], text_l[$], out_l[$];
    jice_ref_bytes_t iv, aad, text, exp_tag;
    bit              err;
    bit              rd_fail;
    bit              match;
    jice_ref_gcm     g;

    r          = new();
    r.qid      = qid;
    r.idx      = idx;
    r.cpl_addr = cpl_addr;
    r.cpl_err  = mem.wr_err(cpl_addr, 64'(CplBytes));
    if (mem.rd_err(desc_addr, 64'(DescBytes))) begin
      r.status       = ST_DESC_RD_ERR;
      r.cookie_known = 1'b0;
      return r;
    end
    db = mem.read_bytes(desc_addr, DescBytes);
    d  = new();
    d.from_bytes(db);
    r.cookie   = d.cookie;
    r.irq      = d.irq;
    r.tag_addr = d.tag_ptr;

    det = check_fields(d);
    if (det != MAL_NONE) begin
      r.status = ST_MALFORMED;
      r.detail = det;
      return r;
    end

    st = buffer_segs(d.gather, d.aad_ptr, 32'(d.aad_len), det, aad_a, aad_l);
    if (st == ST_OK) st = buffer_segs(d.gather, d.text_ptr, 32'(d.text_len), det, text_a, text_l);
    if (st == ST_OK) st = buffer_segs(d.gather, d.out_ptr, 32'(d.text_len), det, out_a, out_l);
    if (st != ST_OK) begin
      r.status = st;
      r.detail = det;
      return r;
    end

    if (!ctxs.installed[d.ctx]) begin
      r.status = ST_NO_KEY;
      return r;
    end

    rd_fail = 1'b0;
    if (int'(d.iv_len) > IvInlineBytes) begin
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
      r.status = ST_RD_ERR;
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
    if (!d.dir || d.gmac) err |= mem.wr_err(d.tag_ptr, 64'(d.tag_len));
    if (err) begin
      r.status = ST_WR_ERR;
      return r;
    end
    r.out_defined = 1'b1;
    if (!match) begin
      r.status = ST_AUTH_FAIL;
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
    return run_job(qid, idx, dbase + slot * DescBytes, cbase + slot * CplBytes);
  endfunction

endclass : jice_ref_engine
