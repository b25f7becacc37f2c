// One job of the write DMA test and its expected effect, from the specification alone
// (programming model, section "Completion record"; write DMA specification, sections "Inputs",
// "Tag and completion writes", "Completion status and error handling"):
// * output: text_len bytes, written in order across the segments (segment lengths add up to
//   text_len; none when text_len is 0), delivered as 16-byte blocks in bus order, the last one
//   with 1..16 bytes, zeros above, and last set;
// * tag: tag_len bytes of the job result's tag (bus order) at tag_ptr, only when tag_wr is set
//   and the result is ST_OK (tag_exp), and not once a data write of the job has failed: never
//   when any data write got an error response, always when none did, and only after the B of
//   every data write of the job (checked by jice_tb_axi_wr_slave);
// * completion record: 16 bytes at cpl_addr, word 0 STATUS [7:0], DETAIL [15:8], QUEUE [23:16],
//   IDX [47:32] (typed in from the programming model), word 1 COOKIE, other bits zero; STATUS
//   follows the precedence of the programming model: the result's status when it is neither
//   ST_OK nor ST_AUTH_FAIL (DETAIL the result's detail), else ST_WR_ERR when a data or tag write
//   returned an error (DETAIL 0), else the result's status (ST_OK or ST_AUTH_FAIL).
class jice_tb_wjob;

  int unsigned           seq;
  jice_wjob_t            wj;
  jice_seg_t             segs    [$];
  jice_oblk_t            blks    [$];
  jice_jres_t            jr;
  bit              [7:0] out     [$];
  longint unsigned       oaddr   [$];  // address of each output byte
  bit                    tag_exp;

  // Completion record word 0 fields (programming model, section "Completion record")
  localparam int unsigned RecStatusLsb = 0;
  localparam int unsigned RecDetailLsb = 8;
  localparam int unsigned RecQueueLsb = 16;
  localparam int unsigned RecPhaseBit = 24;
  localparam int unsigned RecIdxLsb = 32;

  function new(int unsigned seq_i);
    seq = seq_i;
    wj = '0;
    jr = '0;
  endfunction

  // Output bytes and blocks for wj.text_len
  function void make_output();
    jice_oblk_t b;
    int unsigned n;
    out.delete();
    blks.delete();
    oaddr.delete();
    foreach (segs[s]) begin
      for (int unsigned i = 0; i < 32'(segs[s].len); i++)
      oaddr.push_back(longint'(segs[s].addr) + i);
    end
    for (int unsigned i = 0; i < 32'(wj.text_len); i++) out.push_back(8'($urandom()));
    for (int unsigned i = 0; i < out.size(); i += BlockBytes) begin
      n = (out.size() - i < BlockBytes) ? out.size() - i : BlockBytes;
      b = '0;
      for (int unsigned j = 0; j < n; j++) b.data[8*j+:8] = out[i+j];
      b.nbytes = BlkCntWidth'(n);
      b.last = (i + n == out.size());
      blks.push_back(b);
    end
  endfunction

  function void make_result(status_e st, detail_e det);
    jr.job = JobTagWidth'(seq);
    // the specification's codes on the design's result port
    jr.status = jice_status_e'(st);
    jr.detail = jice_mal_e'(det);
    jr.tag_len = wj.tag_len;
    jr.tag = '0;
    for (int unsigned j = 0; j < 32'(wj.tag_len); j++) jr.tag[8*j+:8] = 8'($urandom());
    tag_exp = wj.tag_wr && st == ST_OK && wj.tag_len != 0;
  endfunction

  function void exp_status(bit wr_err, output status_e st, output detail_e det);
    if ((status_e'(jr.status) != ST_OK) && (status_e'(jr.status) != ST_AUTH_FAIL)) begin
      st = status_e'(jr.status);
      det = detail_e'(jr.detail);
    end else if (wr_err) begin
      st = ST_WR_ERR;
      det = MAL_NONE;
    end else begin
      st = status_e'(jr.status);
      det = MAL_NONE;
    end
  endfunction

  function bit [127:0] record(bit wr_err);
    status_e st;
    detail_e    det;
    bit [63:0]    w0;
    bit [63:0]    w1;
    exp_status(wr_err, st, det);
    w0 = '0;
    w0[RecStatusLsb+:8] = st;
    w0[RecDetailLsb+:8] = det;
    w0[RecQueueLsb+:8] = 8'(wj.qid);
    w0[RecPhaseBit] = wj.cpl_phase;
    w0[RecIdxLsb+:16] = wj.idx;
    w1 = {32'h0, wj.cookie};
    return {w1, w0};
  endfunction

  // Registers every writable byte, the data bytes and the bytes of a tag that may be written
  function void enroll(jice_tb_axi_wr_slave slv);
    int unsigned k;
    k = 0;
    foreach (segs[s]) begin
      for (int unsigned i = 0; i < 32'(segs[s].len); i++) begin
        slv.allow(longint'(segs[s].addr) + i, seq, jice_tb_axi_wr_slave::KindData, out[k]);
        k++;
      end
    end
    if (tag_exp) begin
      for (int unsigned j = 0; j < 32'(wj.tag_len); j++) begin
        slv.allow(longint'(wj.tag_ptr) + j, seq, jice_tb_axi_wr_slave::KindTag, jr.tag[8*j+:8]);
      end
    end
    for (int unsigned j = 0; j < CplBytes; j++) begin
      slv.allow(longint'(wj.cpl_addr) + j, seq, jice_tb_axi_wr_slave::KindCpl, 8'h00);
    end
    slv.add_owner(seq, 32'(wj.text_len), tag_exp ? 32'(wj.tag_len) : 0);
  endfunction

  // Buffers of the job as (address, length) pairs: segments, tag field, completion record
  function void buffers(ref longint unsigned a[$], ref int unsigned n[$]);
    foreach (segs[s]) begin
      a.push_back(longint'(segs[s].addr));
      n.push_back(32'(segs[s].len));
    end
    a.push_back(longint'(wj.tag_ptr));
    n.push_back(32'(wj.tag_len));
    a.push_back(longint'(wj.cpl_addr));
    n.push_back(CplBytes);
  endfunction

  function string describe();
    string s;
    s = $sformatf("job %0d (q %0d idx %0d, %0d bytes to", seq, wj.qid, wj.idx, wj.text_len);
    foreach (segs[i]) s = {s, $sformatf(" 0x%0h+%0d", segs[i].addr, segs[i].len)};
    s = {
      s,
      $sformatf(
        ", tag %0d bytes at 0x%0h wr %0d, cpl at 0x%0h, result %s)",
        wj.tag_len,
        wj.tag_ptr,
        wj.tag_wr,
        wj.cpl_addr,
        jr.status.name()
      )
    };
    return s;
  endfunction

endclass : jice_tb_wjob
