// One look-aside job as the test asks for it, and its place in memory.
//
// The test sets the request fields (queue, context, direction, GMAC, form, lengths, data,
// segment lengths, alignment, a malformed variant or a bus error phase); build() allocates and
// writes the buffers, the gather and scatter lists and the descriptor fields into memory, with
// guard bytes around every buffer and write regions on the buffers the engine may write. After
// the software driver posts the job, idx, desc_addr and cpl_addr say where it sits in its ring,
// and cands holds the outcomes predicted by the reference model (one per key state the job may
// see while a key install on its context is in progress). Field positions, reserved masks,
// limits, detail and status codes are the specification's (jice_env_spec_pkg, through
// jice_ref_spec and its descriptor codec), never the RTL's.
//
// An AES-CMAC job (cmac set; programming model, "AES-CMAC jobs") takes text as its message and
// tag_len as its MAC length; dir 0 generates (the MAC buffer is a write region), dir 1 verifies
// against tag_in. It has no IV, AAD or output buffer: the fields the specification says a CMAC
// job ignores (words 2, 4, 6 and 7) get random values, so a read or write through them shows.
class jice_job;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } buf_t;

  // ---------------------------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------------------------
  string name;
  int unsigned q;
  bit [7:0] ctx;
  bit dir;  // 0 encrypt, 1 decrypt
  bit gmac;
  bit cmac;  // AES-CMAC: dir 0 generate, 1 verify; text is the message, tag_len the MAC length
  bit gather;
  bit irq;
  int unsigned tag_len;
  jice_ref_bytes_t iv;
  jice_ref_bytes_t aad;
  jice_ref_bytes_t text;  // plaintext (encryption) or ciphertext (decryption)
  jice_ref_bytes_t tag_in;  // decryption: the expected tag placed at the tag pointer
  int unsigned aad_segs[$];  // gather: segment lengths (empty: drawn at random)
  int unsigned text_segs[$];
  int unsigned out_segs[$];
  bit aligned;  // buffers 64-byte aligned (else a random byte offset)
  int unsigned max_segs;  // most segments drawn per list
  bit [31:0] cookie;

  // Faults
  jice_mal_e mal;  // descriptor fault to create (MAL_NONE: none)
  int unsigned mal_variant;  // which form of the fault
  jice_err_phase_e err_phase;  // bus error to inject
  bit [1:0] err_resp;
  int unsigned err_where;  // 0 whole buffer, 1 first byte, 2 last byte

  // Intent: the status the test means to cause (checked against the model prediction)
  bit has_intent;
  jice_status_e intent_status;
  jice_mal_e intent_detail;

  // ---------------------------------------------------------------------------------------------
  // Placement (build and post)
  // ---------------------------------------------------------------------------------------------
  jice_ref_desc desc;
  buf_t bufs[$];  // every buffer, for the guard check
  buf_t out_bufs[$];  // output segments
  longint unsigned tag_addr;
  jice_ref_bytes_t tag_init;  // tag buffer content before the job
  longint unsigned iv_addr;
  longint unsigned list_addr[3];  // AAD, text, output list (gather)
  int unsigned list_len[3];  // entries
  longint unsigned seg0_addr[3];  // first segment of AAD, text, output
  longint unsigned segn_addr[3];  // last byte of AAD, text, output
  int unsigned seg0_len[3];
  int unsigned wr_regions[$];
  longint unsigned err_addr;  // start of the injected error range (0: none)
  int unsigned err_len;
  bit err_write;
  int unsigned idx;
  longint unsigned desc_addr;
  longint unsigned cpl_addr;
  bit cpl_phase;  // PHASE its completion record must carry
  longint unsigned post_cycle;
  jice_ref_result cands[$];
  jice_key_size_e key_size;  // key size of the context when posted (coverage)

  localparam bit [7:0] OutFill = 8'ha5;  // output buffers before the job
  localparam bit [7:0] TagFill = 8'h3c;  // tag buffer of an encryption before the job

  function new(string name = "job");
    this.name     = name;
    q             = 0;
    ctx           = 0;
    dir           = 1'b0;
    gmac          = 1'b0;
    cmac          = 1'b0;
    gather        = 1'b0;
    irq           = 1'b0;
    tag_len       = 16;
    aligned       = 1'b0;
    max_segs      = MaxListEntries;
    cookie        = $urandom();
    mal           = MAL_NONE;
    mal_variant   = 0;
    err_phase     = ERR_NONE;
    err_resp      = AxiRespSlv;
    err_where     = 0;
    has_intent    = 1'b0;
    intent_status = ST_OK;
    intent_detail = MAL_NONE;
    err_addr      = 0;
    err_len       = 0;
  endfunction

  function void expect_status(jice_status_e st, jice_mal_e det = MAL_NONE);
    has_intent    = 1'b1;
    intent_status = st;
    intent_detail = det;
  endfunction

  static function jice_ref_bytes_t rand_bytes(int unsigned n);
    jice_ref_bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'($urandom()));
    return b;
  endfunction

  // n bytes split into k random nonzero segments (k limited to n)
  static function void split(int unsigned n, int unsigned k, ref int unsigned segs[$]);
    int unsigned left;
    segs.delete();
    if (n == 0) return;
    if (k > n) k = n;
    if (k == 0) k = 1;
    left = n;
    for (int unsigned i = 0; i < k - 1; i++) begin
      int unsigned s;
      s = $urandom_range(left - (k - 1 - i), 1);
      // keep most segments short so that every one of them varies its alignment
      if ($urandom_range(3) != 0 && s > 64) s = $urandom_range(64, 1);
      segs.push_back(s);
      left -= s;
    end
    segs.push_back(left);
  endfunction

  function int unsigned text_len();
    return text.size();
  endfunction

  function int unsigned offset(jice_mem_alloc alloc);
    return aligned ? 0 : $urandom_range(63);
  endfunction

  // One buffer of data (may be empty), with guards
  function longint unsigned place_buf(jice_axi_mem mem, jice_mem_alloc alloc,
                                      const ref jice_ref_bytes_t data, input int unsigned from,
                                      input int unsigned n);
    longint unsigned a;
    buf_t            b;
    a = alloc.alloc(n, 64, offset(alloc));
    for (int unsigned i = 0; i < n; i++) mem.write_byte(a + i, data[from+i]);
    b.addr = a;
    b.len  = n;
    bufs.push_back(b);
    return a;
  endfunction

  // Input buffer (AAD or text): its pointer, or its list pointer in the gather form
  function longint unsigned place_input(jice_axi_mem mem, jice_mem_alloc alloc, int unsigned k,
                                        const ref jice_ref_bytes_t data, ref int unsigned segs[$]);
    longint unsigned ptrs[$];
    longint unsigned a;
    int unsigned     ofs;
    buf_t            b;
    if (data.size() == 0 && segs.size() == 0) begin
      // no buffer: the pointer is ignored
      return {$urandom_range(32'hffff), 32'($urandom())} & ~64'hf;
    end
    if (!gather) begin
      a            = place_buf(mem, alloc, data, 0, data.size());
      seg0_addr[k] = a;
      seg0_len[k]  = data.size();
      segn_addr[k] = a + data.size() - 1;
      return a;
    end
    if (segs.size() == 0) split(data.size(), $urandom_range(max_segs, 1), segs);
    ofs = 0;
    foreach (segs[s]) begin
      int unsigned n;
      n = (ofs + segs[s] <= data.size()) ? segs[s] : 0;
      a = place_buf(mem, alloc, data, ofs, n);
      ptrs.push_back(a);
      if (s == 0) begin
        seg0_addr[k] = a;
        seg0_len[k]  = segs[s];
      end
      if (segs[s] != 0) segn_addr[k] = a + segs[s] - 1;
      ofs += n;
    end
    return place_list(mem, alloc, k, ptrs, segs);
  endfunction

  function longint unsigned place_list(jice_axi_mem mem, jice_mem_alloc alloc, int unsigned k,
                                       const ref longint unsigned ptrs[$],
                                       const ref int unsigned segs[$]);
    longint unsigned l;
    buf_t            b;
    l = alloc.alloc(ListEntryBytes * (segs.size() + 1), ListEntryBytes, 0);
    jice_ref_desc::write_list(mem, l, ptrs, segs);
    // an entry past the list that would end any sum: a zero length
    mem.write_u64(l + ListEntryBytes * segs.size(), 64'h0);
    mem.write_u64(l + ListEntryBytes * segs.size() + 8, 64'h0);
    list_addr[k] = l;
    list_len[k]  = segs.size();
    b.addr       = l;
    b.len        = ListEntryBytes * (segs.size() + 1);
    bufs.push_back(b);
    return l;
  endfunction

  // Output buffer or scatter list; every segment is a write region prefilled with OutFill
  function longint unsigned place_output(jice_axi_mem mem, jice_mem_alloc alloc, int unsigned n);
    longint unsigned ptrs[$];
    longint unsigned a;
    buf_t            b;
    if (n == 0 && out_segs.size() == 0) return {$urandom_range(32'hffff), 32'($urandom())} & ~64'hf;
    if (!gather) out_segs = '{n};
    else if (out_segs.size() == 0) split(n, $urandom_range(max_segs, 1), out_segs);
    foreach (out_segs[s]) begin
      a = alloc.alloc(out_segs[s], 64, offset(alloc));
      mem.fill_range(a, out_segs[s], OutFill);
      b.addr = a;
      b.len  = out_segs[s];
      bufs.push_back(b);
      out_bufs.push_back(b);
      if (out_segs[s] != 0) wr_regions.push_back(mem.add_wr_region(a, out_segs[s], "output"));
      ptrs.push_back(a);
      if (s == 0) begin
        seg0_addr[2] = a;
        seg0_len[2]  = out_segs[s];
      end
      if (out_segs[s] != 0) segn_addr[2] = a + out_segs[s] - 1;
    end
    if (!gather) return ptrs[0];
    return place_list(mem, alloc, 2, ptrs, out_segs);
  endfunction

  // Allocate and write everything the descriptor points to, and fill in the descriptor
  function void build(jice_axi_mem mem, jice_mem_alloc alloc);
    buf_t b;
    desc          = new();
    desc.ctx      = ctx;
    desc.dir      = dir;
    desc.gmac     = gmac;
    desc.cmac     = cmac;
    desc.gather   = gather;
    desc.irq      = irq;
    desc.tag_len  = 5'(tag_len);
    desc.iv_len   = 7'(iv.size());
    desc.aad_len  = 16'(aad.size());
    desc.text_len = 16'(text.size());
    desc.cookie   = cookie;
    desc.w0_rsv   = '0;
    desc.w1_rsv   = '0;
    // IV (a CMAC job has none: words 6 and 7 are ignored and get random values)
    if (cmac) begin
      desc.w6 = {$urandom(), $urandom()};
      desc.w7 = {$urandom(), $urandom()};
      iv_addr = 0;
    end else if (iv.size() <= IvInlineBytes) begin
      desc.set_iv_inline(iv);
      iv_addr = 0;
    end else begin
      iv_addr = place_buf(mem, alloc, iv, 0, iv.size());
      desc.w6 = iv_addr;
      desc.w7 = '0;
    end
    desc.aad_ptr  = place_input(mem, alloc, 0, aad, aad_segs);
    desc.text_ptr = place_input(mem, alloc, 1, text, text_segs);
    // a CMAC job writes no output: word 4 is ignored
    if (cmac) desc.out_ptr = {$urandom(), $urandom()};
    else desc.out_ptr = place_output(mem, alloc, text.size());
    // tag buffer: the expected tag of a decryption, or the area the tag is written to
    tag_addr = alloc.alloc(tag_len, 64, offset(alloc));
    if (dir && !gmac) begin
      for (int unsigned i = 0; i < tag_len; i++) begin
        mem.write_byte(tag_addr + i, (i < tag_in.size()) ? tag_in[i] : 8'h00);
      end
    end else begin
      mem.fill_range(tag_addr, tag_len, TagFill);
      if (tag_len != 0) wr_regions.push_back(mem.add_wr_region(tag_addr, tag_len, "tag"));
    end
    tag_init     = mem.read_bytes(tag_addr, tag_len);
    b.addr       = tag_addr;
    b.len        = tag_len;
    bufs.push_back(b);
    desc.tag_ptr = tag_addr;
    apply_mal(mem);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Descriptor faults (programming model, status ST_MALFORMED and its details)
  // ---------------------------------------------------------------------------------------------
  function void apply_mal(jice_axi_mem mem);
    bit [63:0] rsv_bits[$];
    case (mal)
      MAL_RESERVED: begin
        for (int unsigned i = 0; i < 64; i++) begin
          if (DescW0Reserved[i]) rsv_bits.push_back(64'd1 << i);
        end
        case (mal_variant % 3)
          0: desc.w0_rsv = rsv_bits[$urandom_range(rsv_bits.size() - 1)];
          1: desc.w1_rsv = 32'd1 << $urandom_range(31);
          default: begin
            // word 7 is reserved when the IV sits behind a pointer
            if (desc.iv_len > IvInlineBytes) desc.w7 = 64'd1 << $urandom_range(63);
            else desc.w0_rsv = rsv_bits[0];
          end
        endcase
      end
      MAL_CMAC_AAD: desc.aad_len = 16'(1 + mal_variant % 65535);
      MAL_CMAC_IV: desc.iv_len = 7'(1 + mal_variant % 127);
      MAL_MAC_LEN: desc.tag_len = 5'((mal_variant % 16 == 0) ? 0 : 16 + mal_variant % 16);
      MAL_CMAC_GMAC: desc.gmac = 1'b1;
      MAL_IV_LEN: desc.iv_len = (mal_variant % 2 == 0) ? 7'd0 : 7'(IvMaxBytes + 1 + mal_variant);
      MAL_TAG_LEN: begin
        int unsigned bad[$] = '{0, 1, 2, 3, 5, 6, 7, 9, 10, 11, 17, 20, 31};
        desc.tag_len = 5'(bad[mal_variant%bad.size()]);
      end
      MAL_CTX: desc.ctx = 8'(SpecNumContexts + mal_variant % (256 - SpecNumContexts + 1));
      MAL_GMAC_TEXT: desc.gmac = 1'b1;
      MAL_ADDR: begin
        bit [63:0] high;
        high = 64'd1 << (AddrWidth + mal_variant % (64 - AddrWidth));
        // a CMAC job uses the message and MAC pointers only
        if (cmac) begin
          if (mal_variant % 2 == 0 || desc.text_len == 0) desc.tag_ptr = desc.tag_ptr | high;
          else desc.text_ptr = desc.text_ptr | high;
        end else begin
          case (mal_variant % 5)
            0: desc.tag_ptr = desc.tag_ptr | high;
            1: desc.aad_ptr = desc.aad_ptr | high;
            2: desc.text_ptr = desc.text_ptr | high;
            3: desc.out_ptr = desc.out_ptr | high;
            default: desc.w6 = desc.w6 | high;
          endcase
        end
      end
      MAL_LIST: begin
        // variants: 0 list pointer not 16-byte aligned; the others come from the segment
        // lengths the test gives (nine entries, a zero length, a sum that misses the length)
        if (mal_variant == 0) begin
          if (desc.aad_len != 0) desc.aad_ptr = desc.aad_ptr + 8;
          else desc.text_ptr = desc.text_ptr + 4;
        end
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bus error injection (after the job sits in its ring slot)
  // ---------------------------------------------------------------------------------------------
  function void range_of(int unsigned k, output longint unsigned a, output int unsigned n);
    case (err_where)
      1: begin
        a = seg0_addr[k];
        n = 1;
      end
      2: begin
        a = segn_addr[k];
        n = 1;
      end
      default: begin
        a = seg0_addr[k];
        n = seg0_len[k];
      end
    endcase
  endfunction

  function void apply_err(jice_axi_mem mem);
    longint unsigned a;
    int unsigned     n;
    bit              wr;
    wr = 1'b0;
    a  = 0;
    n  = 0;
    case (err_phase)
      ERR_DESC: begin
        a = desc_addr;
        n = DescBytes;
      end
      ERR_LIST: begin
        for (int k = 2; k >= 0; k--) begin
          if (list_len[k] != 0) begin
            a = list_addr[k];
            n = ListEntryBytes * list_len[k];
          end
        end
      end
      ERR_IV: begin
        a = iv_addr;
        n = iv.size();
      end
      ERR_AAD: range_of(0, a, n);
      ERR_TEXT: range_of(1, a, n);
      ERR_TAG_RD: begin
        a = tag_addr;
        n = tag_len;
      end
      ERR_OUT_WR: begin
        range_of(2, a, n);
        wr = 1'b1;
      end
      ERR_TAG_WR: begin
        a  = tag_addr;
        n  = tag_len;
        wr = 1'b1;
      end
      ERR_CPL_WR: begin
        a  = cpl_addr;
        n  = CplBytes;
        wr = 1'b1;
      end
      default: ;
    endcase
    if (n == 0) return;
    err_addr  = a;
    err_len   = n;
    err_write = wr;
    if (wr) mem.add_wr_err(a, n, err_resp);
    else mem.add_rd_err(a, n, err_resp);
  endfunction

  function void release_job(jice_axi_mem mem);
    foreach (wr_regions[i]) mem.remove_wr_region(wr_regions[i]);
    wr_regions.delete();
    if (err_len != 0) mem.remove_errs_at(err_addr);
  endfunction

  function string sprint();
    return $sformatf(
      {
        "%s q %0d ctx %0d %s%s%s tag %0d iv %0d aad %0d text %0d", "%s%s"
      },
      name,
      q,
      ctx,
      cmac ? jice_env_report::pick(
        dir, "cmac-verify", "cmac-generate"
      ) : jice_env_report::pick(
        gmac, "gmac", jice_env_report::pick(dir, "dec", "enc")
      ),
      jice_env_report::pick(
        gather, " gather", ""
      ),
      jice_env_report::pick(
        irq, " irq", ""
      ),
      tag_len,
      iv.size(),
      aad.size(),
      text.size(),
      (mal != MAL_NONE) ? $sformatf(
        " mal %s/%0d", mal.name(), mal_variant
      ) : "",
      (err_phase != ERR_NONE) ? $sformatf(
        " err %s", err_phase.name()
      ) : ""
    );
  endfunction

endclass : jice_job
