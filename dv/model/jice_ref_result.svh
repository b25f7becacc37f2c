// Expected outcome of one job: status and detail, the output bytes and where they go (one
// address and length per scatter segment), the tag write, and the completion record
// (programming model, "Completion record"). Output bytes are defined for ST_OK and ST_AUTH_FAIL
// (decryption writes the unauthenticated plaintext); for every other status the output buffer is
// undefined and no tag is written. After ST_DESC_RD_ERR the cookie field is zero. Status, detail
// and the record layout are those of jice_ref_spec.
class jice_ref_result;

  bit [7:0] qid;
  bit [15:0] idx;
  longint unsigned cpl_addr;
  jice_ref_spec::status_e status;
  jice_ref_spec::detail_e detail;
  bit [31:0] cookie;
  bit cookie_known;
  bit irq;
  bit cpl_err;  // the completion record write itself fails
  bit phase;  // PHASE of the record (jice_ref_spec::cpl_phase of its index and ring)

  bit out_defined;  // out_bytes must be found at the output segments
  jice_ref_bytes_t out_bytes;  // ciphertext (encryption) or plaintext (decryption)
  longint unsigned out_addr[$];  // output segments
  int unsigned out_len[$];

  bit tag_write;  // the engine writes tag_bytes at tag_addr
  bit out_wr_err;  // an output write fails: the tag is then never written
  longint unsigned tag_addr;
  jice_ref_bytes_t tag_bytes;  // the computed tag, TAG_LEN bytes (also for decryption)

  function new();
    status       = jice_ref_spec::ST_OK;
    detail       = jice_ref_spec::MAL_NONE;
    cookie_known = 1'b1;
  endfunction

  // The 16-byte completion record
  function jice_ref_bytes_t cpl_bytes();
    jice_ref_bytes_t b;
    bit [63:0]       w0;
    bit [63:0]       w1;
    w0 = (64'(status) << jice_ref_spec::CplStatusLsb) | (64'(detail) << jice_ref_spec::CplDetailLsb)
       | (64'(qid) << jice_ref_spec::CplQueueLsb) | (64'(idx) << jice_ref_spec::CplIdxLsb)
       | (64'(phase) << jice_ref_spec::CplPhaseBit);
    w1 = 64'(cookie);
    for (int unsigned k = 0; k < 8; k++) b.push_back(w0[8*k+:8]);
    for (int unsigned k = 0; k < 8; k++) b.push_back(w1[8*k+:8]);
    return b;
  endfunction

  // Byte mask of the record that is defined (the cookie after a descriptor read error is not)
  function bit cpl_byte_known(int unsigned i);
    return cookie_known || i < 8 || i >= 12;
  endfunction

  // The tag area must keep its old bytes: no tag write is expected and none can have started
  // (after ST_WR_ERR from the tag write itself, that write has gone out)
  function bit tag_unchanged();
    return !tag_write && (status != jice_ref_spec::ST_WR_ERR || out_wr_err);
  endfunction

  // Apply the expected writes of the job to a memory image
  function void apply(jice_ref_mem mem, bit with_cpl = 1'b1);
    int unsigned ofs;
    jice_ref_bytes_t b;
    if (out_defined) begin
      ofs = 0;
      foreach (out_addr[s]) begin
        for (int unsigned i = 0; i < out_len[s]; i++) begin
          mem.write_byte(out_addr[s] + 64'(i), out_bytes[ofs+i]);
        end
        ofs += out_len[s];
      end
    end
    if (tag_write) mem.write_bytes(tag_addr, tag_bytes);
    if (with_cpl && !cpl_err) begin
      b = cpl_bytes();
      mem.write_bytes(cpl_addr, b);
    end
  endfunction

  function string sprint();
    return $sformatf(
      "q %0d idx %0d status %s detail %s cookie %h out %0d bytes tag %s",
      qid,
      idx,
      status.name(),
      detail.name(),
      cookie,
      out_bytes.size(),
      jice_ref_util::to_hex(
        tag_bytes
      )
    );
  endfunction

endclass : jice_ref_result
