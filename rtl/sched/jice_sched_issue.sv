// Scheduler job issue: one checked descriptor at a time, in order, to the formatter and the
// write DMA.
//
// For the descriptor at the head of the decode FIFO it pushes the job record (jice_job_t), the
// write job (jice_wjob_t) and their segments into four two-entry output FIFOs; each push
// proceeds on its own as its FIFO has room, and the head leaves when all are done. Compact form:
// AAD segment (AAD_LEN > 0) and text segment (TEXT_LEN > 0) on rseg, output segment
// (TEXT_LEN > 0) on wseg; a compact job with one read segment issues in one cycle, with two in
// two. Gather form with ST_OK: the list walker (started by decode, ahead of issue) gives the
// status and the segment counts when the job reaches the head, and its segments are passed
// through. A job with a status other than ST_OK has no segments, zero AAD and text lengths and
// no tag write.
// An AES-CMAC job passes its message as the text segments; it has no output segments and its
// write job has no text bytes.
// Completion address: cpl_addr from decode; completion phase: NOT bit RING_SIZE of the index
// (the ring size of a queue with jobs in flight cannot change). tag_wr = status ST_OK and
// (encryption, GMAC or CMAC generate).
// Latency: a record pushed in cycle t is at its FIFO output in cycle t + 1.
// Handshakes: valid/ready on dec, lres, lrseg, lwseg, job, rseg, wjob and wseg.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_sched_types.svh"
module jice_sched_issue
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_job_t = `JICE_JOB_T(Cfg),
  localparam type jice_wjob_t = `JICE_WJOB_T(Cfg),
  localparam type jice_sched_desc_t = `JICE_SCHED_DESC_T(Cfg)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             test_en_i,  // opens the clock gates for scan
  // ring size of each queue (Q_RING_SIZE), for the completion phase
  input  logic [RingLog2Width-1:0] ring_log2_i [Cfg.NumQueues],
  // checked descriptors
  input  logic             dec_valid_i,
  output logic             dec_ready_o,
  input  jice_sched_desc_t dec_i,
  // list walker: result and segments of the gather job at the head
  input  logic             lres_valid_i,
  output logic             lres_ready_o,
  input  jice_sched_lres_t lres_i,
  input  logic             lrseg_valid_i,
  output logic             lrseg_ready_o,
  input  jice_seg_t        lrseg_i,
  input  logic             lwseg_valid_i,
  output logic             lwseg_ready_o,
  input  jice_seg_t        lwseg_i,
  // formatter: job and read segments
  output logic             job_valid_o,
  input  logic             job_ready_i,
  output jice_job_t        job_o,
  output logic             rseg_valid_o,
  input  logic             rseg_ready_i,
  output jice_seg_t        rseg_o,
  // write DMA: write job and output segments
  output logic             wjob_valid_o,
  input  logic             wjob_ready_i,
  output jice_wjob_t       wjob_o,
  output logic             wseg_valid_o,
  input  logic             wseg_ready_i,
  output jice_seg_t        wseg_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned RsegWidth = ListCntWidth + 1;  // AAD plus text segments, 0..16

  // ---------------------------------------------------------------------------------------------
  // Head state
  // ---------------------------------------------------------------------------------------------
  logic res_got_d;
  logic res_got_q;
  jice_sched_lres_t res_q;
  logic job_sent_d;
  logic job_sent_q;
  logic wjob_sent_d;
  logic wjob_sent_q;
  logic [RsegWidth-1:0] rseg_cnt_d;
  logic [RsegWidth-1:0] rseg_cnt_q;
  logic [ListCntWidth-1:0] wseg_cnt_d;
  logic [ListCntWidth-1:0] wseg_cnt_q;

  logic                    need_walk;
  logic                    info_ok;     // status and segment counts known
  jice_status_e            status;
  jice_mal_e               detail;
  logic                    ok;
  logic [ListCntWidth-1:0] aad_n;
  logic [ListCntWidth-1:0] text_n;
  logic [ListCntWidth-1:0] out_n;
  logic [RsegWidth-1:0] rseg_total;

  assign need_walk = dec_valid_i && dec_i.gather && (dec_i.status == ST_OK);
  assign info_ok   = dec_valid_i && (!need_walk || res_got_q);
  assign status    = need_walk ? res_q.status : dec_i.status;
  assign detail    = need_walk ? res_q.detail : dec_i.detail;
  assign ok        = (status == ST_OK);

  // Segment counts of a gather job come from its walk result once it is taken: until then res_q
  // holds the previous gather job's result (or nothing since reset), and the counts are zero
  always_comb begin
    aad_n  = '0;
    text_n = '0;
    out_n  = '0;
    if (ok && need_walk && res_got_q) begin
      aad_n  = res_q.aad_n;
      text_n = res_q.text_n;
      out_n  = res_q.out_n;
    end else if (ok) begin
      aad_n  = ListCntWidth'(dec_i.aad_len != '0);
      text_n = ListCntWidth'(dec_i.text_len != '0);
      out_n  = ListCntWidth'((dec_i.text_len != '0) && !dec_i.cmac);
    end
  end

  assign rseg_total = RsegWidth'(aad_n) + RsegWidth'(text_n);

  // ---------------------------------------------------------------------------------------------
  // List walk result of the gather job at the head (walks are in the same order as the jobs)
  // ---------------------------------------------------------------------------------------------
  assign lres_ready_o = need_walk && !res_got_q;

  // ---------------------------------------------------------------------------------------------
  // Records and segments
  // ---------------------------------------------------------------------------------------------
  jice_job_t  job;
  jice_wjob_t wjob;
  jice_seg_t  rseg_compact;
  logic job_push;
  logic job_in_ready;
  logic wjob_push;
  logic wjob_in_ready;
  logic rseg_push;
  logic rseg_in_ready;
  logic wseg_push;
  logic wseg_in_ready;
  jice_seg_t rseg_in;
  jice_seg_t wseg_in;
  logic rseg_more;
  logic wseg_more;
  logic job_fire;
  logic wjob_fire;
  logic rseg_fire;
  logic wseg_fire;
  logic head_done;

  always_comb begin
    job           = '0;
    job.qid       = dec_i.qid;
    job.idx       = dec_i.idx;
    job.ctx       = dec_i.ctx;
    job.dir       = dec_i.dir;
    job.gmac      = dec_i.gmac;
    job.cmac      = dec_i.cmac;
    job.iv_len    = dec_i.iv_len;
    job.iv_inline = dec_i.iv;
    job.iv_ptr    = dec_i.iv[AddrWidth-1:0];
    job.aad_len   = ok ? dec_i.aad_len : '0;
    job.text_len  = ok ? dec_i.text_len : '0;
    job.tag_len   = dec_i.tag_len;
    job.tag_ptr   = dec_i.tag_ptr;
    job.aad_segs  = SegCountWidth'(aad_n);
    job.text_segs = SegCountWidth'(text_n);
    job.status    = status;
    job.detail    = detail;
  end

  always_comb begin
    wjob          = '0;
    wjob.qid      = dec_i.qid;
    wjob.idx      = dec_i.idx;
    wjob.cookie   = dec_i.cookie;
    wjob.cpl_addr = dec_i.cpl_addr;
    wjob.tag_ptr  = dec_i.tag_ptr;
    wjob.tag_len  = dec_i.tag_len;
    // A CMAC job with ST_OK has the GMAC bit clear: it writes its MAC when it generates one
    wjob.tag_wr   = ok && (!dec_i.dir || dec_i.gmac);
    wjob.text_len = (ok && !dec_i.cmac) ? dec_i.text_len : '0;
    wjob.dst_segs = SegCountWidth'(out_n);
    wjob.irq      = dec_i.irq;
    wjob.cpl_phase = !dec_i.idx[ring_log2_i[dec_i.qid]];
  end

  // Compact read segments: AAD first (if any), then text
  always_comb begin
    if ((rseg_cnt_q == '0) && (aad_n != '0)) begin
      rseg_compact.addr = dec_i.aad_ptr;
      rseg_compact.len  = dec_i.aad_len;
    end else begin
      rseg_compact.addr = dec_i.text_ptr;
      rseg_compact.len  = dec_i.text_len;
    end
  end

  assign rseg_more = info_ok && (rseg_cnt_q < rseg_total);
  assign wseg_more = info_ok && (wseg_cnt_q < out_n);

  assign job_push  = info_ok && !job_sent_q;
  assign wjob_push = info_ok && !wjob_sent_q;
  assign rseg_push = rseg_more && (!need_walk || lrseg_valid_i);
  assign wseg_push = wseg_more && (!need_walk || lwseg_valid_i);
  assign rseg_in   = need_walk ? lrseg_i : rseg_compact;
  assign wseg_in.addr = need_walk ? lwseg_i.addr : dec_i.out_ptr;
  assign wseg_in.len  = need_walk ? lwseg_i.len : dec_i.text_len;

  assign lrseg_ready_o = need_walk && rseg_more && rseg_in_ready;
  assign lwseg_ready_o = need_walk && wseg_more && wseg_in_ready;

  assign job_fire  = job_push && job_in_ready;
  assign wjob_fire = wjob_push && wjob_in_ready;
  assign rseg_fire = rseg_push && rseg_in_ready;
  assign wseg_fire = wseg_push && wseg_in_ready;

  assign head_done = info_ok && (job_sent_q || job_fire) && (wjob_sent_q || wjob_fire) &&
                     ((rseg_cnt_q + RsegWidth'(rseg_fire)) == rseg_total) &&
                     ((wseg_cnt_q + ListCntWidth'(wseg_fire)) == out_n);
  assign dec_ready_o = head_done;

  always_comb begin
    res_got_d   = res_got_q || (lres_valid_i && lres_ready_o);
    job_sent_d  = job_sent_q || job_fire;
    wjob_sent_d = wjob_sent_q || wjob_fire;
    rseg_cnt_d  = rseg_cnt_q + RsegWidth'(rseg_fire);
    wseg_cnt_d  = wseg_cnt_q + ListCntWidth'(wseg_fire);
    if (head_done) begin
      res_got_d   = 1'b0;
      job_sent_d  = 1'b0;
      wjob_sent_d = 1'b0;
      rseg_cnt_d  = '0;
      wseg_cnt_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_got_q   <= 1'b0;
      job_sent_q  <= 1'b0;
      wjob_sent_q <= 1'b0;
      rseg_cnt_q  <= '0;
      wseg_cnt_q  <= '0;
    end else begin
      res_got_q   <= res_got_d;
      job_sent_q  <= job_sent_d;
      wjob_sent_q <= wjob_sent_d;
      rseg_cnt_q  <= rseg_cnt_d;
      wseg_cnt_q  <= wseg_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lres_valid_i && lres_ready_o) begin
      res_q <= lres_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output FIFOs
  // ---------------------------------------------------------------------------------------------
  jice_fifo #(
    .T    (jice_job_t),
    .Depth(OutDepth)
  ) u_job_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (job_push),
    .in_ready_o (job_in_ready),
    .in_data_i  (job),
    .out_valid_o(job_valid_o),
    .out_ready_i(job_ready_i),
    .out_data_o (job_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fifo #(
    .T    (jice_seg_t),
    .Depth(OutDepth)
  ) u_rseg_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rseg_push),
    .in_ready_o (rseg_in_ready),
    .in_data_i  (rseg_in),
    .out_valid_o(rseg_valid_o),
    .out_ready_i(rseg_ready_i),
    .out_data_o (rseg_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fifo #(
    .T    (jice_wjob_t),
    .Depth(OutDepth)
  ) u_wjob_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (wjob_push),
    .in_ready_o (wjob_in_ready),
    .in_data_i  (wjob),
    .out_valid_o(wjob_valid_o),
    .out_ready_i(wjob_ready_i),
    .out_data_o (wjob_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fifo #(
    .T    (jice_seg_t),
    .Depth(OutDepth)
  ) u_wseg_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (wseg_push),
    .in_ready_o (wseg_in_ready),
    .in_data_i  (wseg_in),
    .out_valid_o(wseg_valid_o),
    .out_ready_i(wseg_ready_i),
    .out_data_o (wseg_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // Walker segments come only after its result, and never more than it announced
  `JICE_ASSERT(LrsegExpected_A, !lrseg_valid_i || (need_walk && res_got_q))
  `JICE_ASSERT(LwsegExpected_A, !lwseg_valid_i || (need_walk && res_got_q))
  // A result is presented until the gather job it belongs to reaches the head
  `JICE_ASSERT(LresHold_A, lres_valid_i && !lres_ready_o |=> lres_valid_i && $stable(lres_i))
  `JICE_ASSERT(RsegCount_A, rseg_cnt_q <= rseg_total || !dec_valid_i)
  `JICE_ASSERT(WsegCount_A, wseg_cnt_q <= out_n || !dec_valid_i)
  // A CMAC job writes no output: no scatter segments, no output bytes
  `JICE_ASSERT(CmacNoOutput_A, !(dec_valid_i && dec_i.cmac) || (out_n == '0))
`ifndef JICE_NO_ASSERT
  logic head_flags;
  logic lres_legal;
  assign head_flags = res_got_q || job_sent_q || wjob_sent_q ||
                      (rseg_cnt_q != '0) || (wseg_cnt_q != '0);
  assign lres_legal = lres_i.status inside {ST_OK, ST_RD_ERR, ST_MALFORMED};
`endif
  `JICE_ASSERT(HeadFlagsClear_A, dec_valid_i || !head_flags)
  `JICE_ASSERT(NoSegsUnlessOk_A, ok || (rseg_total == '0 && out_n == '0) || !dec_valid_i)
  `JICE_ASSERT(LresStatus_A, !(lres_valid_i && lres_ready_o) || lres_legal)

endmodule : jice_sched_issue
