// Write DMA job tracker: the job table, the tag and completion stages, and the write-response
// bookkeeping, all in job order.
//
// A write job takes the table slot at the allocation pointer; five pointers walk the table in
// order: alloc (job accepted), ag (header taken by the address generator), t (job result taken,
// tag write requested), c (completion requested), e (completion acknowledged, slot freed).
// T stage: waits for the job result and, for a job with data, for the commit of its last data
// burst; writes the tag when tag_wr is set and the result is ST_OK. C stage: waits until the B
// response of the job's last data burst and of its last tag burst have been processed (B returns
// in AW order, so every earlier write of the job is then acknowledged too), then requests the
// completion record. The B response of the completion pulses the completion event.
// Completion status: the job result's status when neither ST_OK nor ST_AUTH_FAIL, else ST_WR_ERR
// when a data or tag
// write returned SLVERR or DECERR, else ST_OK.
// Latency: result at jres_i in cycle t -> tag request at swr_o in t+2; last B of the job in
// cycle u (at bdone_i) -> completion request at swr_o in u+2; completion B at bdone_i in cycle
// v -> cpl_evt_valid_o in v+1.
// Handshakes: wjob, jres, ag and swr are valid/ready; bdone_i and cpl_evt_o have no ready.
module jice_wdma_job
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_wdma_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  // Write jobs from the scheduler
  input  logic            wjob_valid_i,
  output logic            wjob_ready_o,
  input  jice_wjob_t      wjob_i,
  // Job results from the crypto core
  input  logic            jres_valid_i,
  output logic            jres_ready_o,
  input  jice_jres_t      jres_i,
  // Job headers for the address generator
  output logic            ag_valid_o,
  input  logic            ag_ready_i,
  output jice_wdma_seq_t  ag_seq_o,
  output logic [3:0]      ag_segs_o,
  // The last data burst of a job was committed to AW (jobs with data, in job order)
  input  logic            d_job_done_i,
  // Tag and completion write requests
  output logic            swr_valid_o,
  input  logic            swr_ready_i,
  output jice_wdma_swr_t  swr_o,
  // Records of bursts whose B response arrived
  input  logic            bdone_valid_i,
  input  jice_wdma_brec_t bdone_i,
  input  logic            bdone_err_i,
  // Completion events
  output logic            cpl_evt_valid_o,
  output jice_cpl_evt_t   cpl_evt_o,
  // No job in flight
  output logic            idle_o
);

  `include "jice_assert.svh"

  localparam int unsigned JresDepth = 2;
  localparam int unsigned JresCntWidth = $clog2(JresDepth + 1);

  `JICE_STATIC_ASSERT(WdmaJobsPow2_A, (WdmaJobs >= 2) && ((WdmaJobs & (WdmaJobs - 1)) == 0),
                      "WdmaJobs must be a power of two")

  typedef logic [SeqPtrWidth-1:0] ptr_t;

  // Job table
  jice_wdma_job_t tab_q       [WdmaJobs];
  jice_status_e   res_status_q[WdmaJobs];
  jice_mal_e      res_detail_q[WdmaJobs];
  logic [WdmaJobs-1:0] tag_sent_d, tag_sent_q;  // a tag write was issued for the job
  logic [WdmaJobs-1:0] err_d, err_q;  // a data or tag write returned an error
  logic [WdmaJobs-1:0] data_bd_d, data_bd_q;  // B of the last data burst processed
  logic [WdmaJobs-1:0] tag_bd_d, tag_bd_q;  // B of the last tag burst processed

  // Pointers
  ptr_t alloc_q;
  ptr_t ag_q;
  ptr_t t_q;
  ptr_t c_q;
  ptr_t e_q;
  jice_wdma_seq_t alloc_idx;
  jice_wdma_seq_t t_idx;
  jice_wdma_seq_t c_idx;
  jice_wdma_seq_t e_idx;
  logic accept;

  // Job results
  logic                    jr_valid;
  logic                    jr_ready;
  // The result's job tag belongs to the formatter; results pair with jobs by order here
  /* verilator lint_off UNUSEDSIGNAL */
  jice_jres_t              jr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JresCntWidth-1:0] jr_count;

  // Data bursts committed for jobs the T stage has not passed yet
  ptr_t dcred_d, dcred_q;

  // T stage
  logic           t_avail;
  logic           t_has_data;
  logic           t_cond;
  logic           t_tag;
  logic           t_grant;
  logic           t_fire;

  // C stage
  logic           c_avail;
  logic           c_cond;
  logic           c_fire;
  jice_status_e   c_status;
  jice_mal_e      c_detail;
  logic [127:0]   c_rec;

  // Request register
  logic           swr_load_ok;
  logic swr_valid_d, swr_valid_q;
  jice_wdma_swr_t swr_d, swr_q;

  // Completion event
  logic bd_cpl;       // B of a completion record's last burst
  logic bd_cpl_part;  // B of the first burst of a record split at a 4 KiB boundary
  logic cpl_err_d, cpl_err_q;  // error response on that first burst
  logic evt_valid_d, evt_valid_q;
  jice_cpl_evt_t evt_d, evt_q;

  assign alloc_idx = alloc_q[SeqWidth-1:0];
  assign t_idx     = t_q[SeqWidth-1:0];
  assign c_idx     = c_q[SeqWidth-1:0];
  assign e_idx     = e_q[SeqWidth-1:0];

  // -------------------------------------------------------------------------------------------
  // Allocation and the address-generator port
  // -------------------------------------------------------------------------------------------
  // Full when alloc is one lap ahead of e
  assign wjob_ready_o = (alloc_q != {~e_q[SeqWidth], e_q[SeqWidth-1:0]});
  assign accept       = wjob_valid_i && wjob_ready_o;

  assign ag_valid_o = (ag_q != alloc_q);
  assign ag_seq_o   = ag_q[SeqWidth-1:0];
  assign ag_segs_o  = tab_q[ag_q[SeqWidth-1:0]].dst_segs;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tab_q[alloc_idx].qid      <= wjob_i.qid;
      tab_q[alloc_idx].idx      <= wjob_i.idx;
      tab_q[alloc_idx].cookie   <= wjob_i.cookie;
      tab_q[alloc_idx].cpl_addr <= wjob_i.cpl_addr;
      tab_q[alloc_idx].tag_ptr  <= wjob_i.tag_ptr;
      tab_q[alloc_idx].tag_len  <= wjob_i.tag_len;
      tab_q[alloc_idx].tag_wr   <= wjob_i.tag_wr;
      tab_q[alloc_idx].irq      <= wjob_i.irq;
      tab_q[alloc_idx].dst_segs <= wjob_i.dst_segs;
    end
  end

  // -------------------------------------------------------------------------------------------
  // T stage: job result and tag write
  // -------------------------------------------------------------------------------------------
  jice_fifo #(
    .T    (jice_jres_t),
    .Depth(JresDepth)
  ) u_jres_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (jres_valid_i),
    .in_ready_o (jres_ready_o),
    .in_data_i  (jres_i),
    .out_valid_o(jr_valid),
    .out_ready_i(jr_ready),
    .out_data_o (jr),
    .count_o    (jr_count)
  );

  assign t_avail    = (t_q != ag_q);
  assign t_has_data = (tab_q[t_idx].dst_segs != 4'd0);
  // The tag goes out after the job's last data burst has been committed to AW
  assign t_cond     = t_avail && jr_valid && (!t_has_data || (dcred_q != '0));
  assign t_tag      = tab_q[t_idx].tag_wr && (jr.status == ST_OK) &&
                      (tab_q[t_idx].tag_len != 5'd0);
  // Completion requests take the request register first
  assign t_grant    = swr_load_ok && !c_cond;
  assign t_fire     = t_cond && (!t_tag || t_grant);
  assign jr_ready   = t_fire;

  always_comb begin
    dcred_d = dcred_q;
    if (d_job_done_i && !(t_fire && t_has_data)) begin
      dcred_d = dcred_q + ptr_t'(1);
    end else if (!d_job_done_i && (t_fire && t_has_data)) begin
      dcred_d = dcred_q - ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_fire) begin
      res_status_q[t_idx] <= jr.status;
      res_detail_q[t_idx] <= jr.detail;
    end
  end

  // -------------------------------------------------------------------------------------------
  // C stage: completion record once every data and tag write of the job is acknowledged
  // -------------------------------------------------------------------------------------------
  assign c_avail  = (c_q != t_q);
  assign c_cond   = c_avail && ((tab_q[c_idx].dst_segs == 4'd0) || data_bd_q[c_idx]) &&
                    (!tag_sent_q[c_idx] || tag_bd_q[c_idx]);
  assign c_fire   = c_cond && swr_load_ok;
  assign c_status = jice_wdma_cpl_status(res_status_q[c_idx], err_q[c_idx]);
  assign c_detail = (res_status_q[c_idx] != ST_OK) ? res_detail_q[c_idx] : MAL_NONE;

  always_comb begin
    c_rec = '0;
    c_rec[CplStatusLsb+:8]  = c_status;
    c_rec[CplDetailLsb+:8]  = c_detail;
    c_rec[CplQueueLsb+:8]   = 8'(tab_q[c_idx].qid);
    c_rec[CplIdxLsb+:16]    = tab_q[c_idx].idx;
    c_rec[64+:32]           = tab_q[c_idx].cookie;
  end

  // -------------------------------------------------------------------------------------------
  // Request register towards the short-write formatter
  // -------------------------------------------------------------------------------------------
  assign swr_load_ok = !swr_valid_q || swr_ready_i;
  assign swr_valid_o = swr_valid_q;
  assign swr_o       = swr_q;

  always_comb begin
    swr_valid_d = swr_valid_q && !swr_ready_i;
    swr_d       = swr_q;
    if (c_fire) begin
      swr_valid_d  = 1'b1;
      swr_d.kind   = WR_CPL;
      swr_d.seq    = c_idx;
      swr_d.addr   = tab_q[c_idx].cpl_addr;
      swr_d.data   = c_rec;
      swr_d.nbytes = BlkCntWidth'(CplBytes);
    end else if (t_fire && t_tag) begin
      swr_valid_d  = 1'b1;
      swr_d.kind   = WR_TAG;
      swr_d.seq    = t_idx;
      swr_d.addr   = tab_q[t_idx].tag_ptr;
      swr_d.data   = jr.tag;
      swr_d.nbytes = BlkCntWidth'(tab_q[t_idx].tag_len);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_fire || (t_fire && t_tag)) begin
      swr_q <= swr_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Write responses: error and last-burst flags per job, completion events
  // -------------------------------------------------------------------------------------------
  // A record that crosses a 4 KiB boundary is two bursts; the event waits for the second
  assign bd_cpl      = bdone_valid_i && (bdone_i.kind == WR_CPL) && bdone_i.last;
  assign bd_cpl_part = bdone_valid_i && (bdone_i.kind == WR_CPL) && !bdone_i.last;

  always_comb begin
    cpl_err_d = cpl_err_q;
    if (bd_cpl_part) begin
      cpl_err_d = cpl_err_q || bdone_err_i;
    end else if (bd_cpl) begin
      cpl_err_d = 1'b0;
    end
  end

  always_comb begin
    err_d      = err_q;
    data_bd_d  = data_bd_q;
    tag_bd_d   = tag_bd_q;
    tag_sent_d = tag_sent_q;
    // The T stage records whether the job's tag is written (its slot is allocated, so never the
    // slot being cleared below)
    if (t_fire) begin
      tag_sent_d[t_idx] = t_tag;
    end
    // A freed slot is taken again: clear its flags (no B of the slot's old job is outstanding)
    if (accept) begin
      err_d[alloc_idx]      = 1'b0;
      data_bd_d[alloc_idx]  = 1'b0;
      tag_bd_d[alloc_idx]   = 1'b0;
      tag_sent_d[alloc_idx] = 1'b0;
    end
    if (bdone_valid_i && (bdone_i.kind != WR_CPL)) begin
      err_d[bdone_i.seq] = err_q[bdone_i.seq] || bdone_err_i;
      if (bdone_i.last && (bdone_i.kind == WR_DATA)) begin
        data_bd_d[bdone_i.seq] = 1'b1;
      end
      if (bdone_i.last && (bdone_i.kind == WR_TAG)) begin
        tag_bd_d[bdone_i.seq] = 1'b1;
      end
    end
  end

  always_comb begin
    evt_valid_d   = bd_cpl;
    evt_d         = evt_q;
    if (bd_cpl) begin
      evt_d.qid     = tab_q[e_idx].qid;
      evt_d.idx     = tab_q[e_idx].idx;
      evt_d.status  = jice_wdma_cpl_status(res_status_q[e_idx], err_q[e_idx]);
      evt_d.detail  = (res_status_q[e_idx] != ST_OK) ? res_detail_q[e_idx] : MAL_NONE;
      evt_d.irq     = tab_q[e_idx].irq;
      evt_d.cpl_err = cpl_err_q || bdone_err_i;
    end
  end

  assign cpl_evt_valid_o = evt_valid_q;
  assign cpl_evt_o       = evt_q;

  always_ff @(posedge clk_i) begin
    if (bd_cpl) begin
      evt_q <= evt_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      ag_q        <= '0;
      t_q         <= '0;
      c_q         <= '0;
      e_q         <= '0;
      dcred_q     <= '0;
      err_q       <= '0;
      data_bd_q   <= '0;
      tag_bd_q    <= '0;
      tag_sent_q  <= '0;
      swr_valid_q <= 1'b0;
      evt_valid_q <= 1'b0;
      cpl_err_q   <= 1'b0;
    end else begin
      alloc_q     <= alloc_q + ptr_t'(accept);
      ag_q        <= ag_q + ptr_t'(ag_valid_o && ag_ready_i);
      t_q         <= t_q + ptr_t'(t_fire);
      c_q         <= c_q + ptr_t'(c_fire);
      e_q         <= e_q + ptr_t'(bd_cpl);
      dcred_q     <= dcred_d;
      err_q       <= err_d;
      data_bd_q   <= data_bd_d;
      tag_bd_q    <= tag_bd_d;
      tag_sent_q  <= tag_sent_d;
      swr_valid_q <= swr_valid_d;
      evt_valid_q <= evt_valid_d;
      cpl_err_q   <= cpl_err_d;
    end
  end

  assign idle_o = (alloc_q == e_q) && (jr_count == '0) && !swr_valid_q && !evt_valid_q &&
                  (dcred_q == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  // Distance from pointer b forward to pointer a
  function automatic int unsigned ptr_dist(ptr_t a, ptr_t b);
    ptr_t d;
    d = a - b;
    return 32'(d);
  endfunction

  // Distance from table index b forward to table index a
  function automatic int unsigned seq_dist(jice_wdma_seq_t a, jice_wdma_seq_t b);
    jice_wdma_seq_t d;
    d = a - b;
    return 32'(d);
  endfunction

  `JICE_ASSERT(WjobStable_A, wjob_valid_i && !wjob_ready_o |=> wjob_valid_i && $stable(wjob_i))
  `JICE_ASSERT(JresStable_A, jres_valid_i && !jres_ready_o |=> jres_valid_i && $stable(jres_i))
  `JICE_ASSERT(WjobSegs_A, wjob_valid_i |-> (wjob_i.dst_segs <= 4'(MaxListEntries)))
  `JICE_ASSERT(WjobDataSegs_A,
               wjob_valid_i |-> ((wjob_i.dst_segs == 4'd0) == (wjob_i.text_len == '0)))
  `JICE_ASSERT(SwrStable_A, swr_valid_o && !swr_ready_i |=> swr_valid_o && $stable(swr_o))
  // e <= c <= t <= ag <= alloc, at most one lap apart
  `JICE_ASSERT(PointerOrder_A, ptr_dist(c_q, e_q) + ptr_dist(t_q, c_q) + ptr_dist(ag_q, t_q
               ) + ptr_dist(alloc_q, ag_q) == ptr_dist(alloc_q, e_q))
  `JICE_ASSERT(PointerLap_A, ptr_dist(alloc_q, e_q) <= WdmaJobs)
  `JICE_ASSERT(DataCreditNoWrap_A, !(d_job_done_i && (dcred_q == '1)))
  `JICE_ASSERT(DataCreditBound_A, 32'(dcred_q) <= ptr_dist(ag_q, t_q))
  `JICE_ASSERT(TagLenLegal_A, t_fire && t_tag |-> jice_tag_len_ok(tab_q[t_idx].tag_len))
  `JICE_ASSERT(TagLenMatch_A, t_fire && t_tag |-> (jr.tag_len == tab_q[t_idx].tag_len))
  `JICE_ASSERT(OneRequest_A, !(c_fire && t_fire && t_tag))
  // A data or tag B belongs to a job whose completion is not requested yet (between c and
  // alloc); a completion B belongs to the oldest job (e)
  `JICE_ASSERT(BdoneJobLive_A, bdone_valid_i && (bdone_i.kind != WR_CPL) |-> (seq_dist(
                               bdone_i.seq, c_idx) < ptr_dist(alloc_q, c_q)))
  `JICE_ASSERT(BdoneCplOrder_A, bd_cpl || bd_cpl_part |-> (bdone_i.seq == e_idx) && (e_q != c_q))
  `JICE_ASSERT(BdoneNotAlloc_A, accept && bdone_valid_i |-> (bdone_i.seq != alloc_idx))
  `JICE_ASSERT(TNotAlloc_A, accept && t_fire |-> (t_idx != alloc_idx))
  // A completion is requested only after the B responses of the job's writes
  `JICE_ASSERT(CplAfterData_A, c_fire && (tab_q[c_idx].dst_segs != 4'd0) |-> data_bd_q[c_idx])
  `JICE_ASSERT(CplAfterTag_A, c_fire && tag_sent_q[c_idx] |-> tag_bd_q[c_idx])
  `JICE_ASSERT(IdleQuiet_A, idle_o |-> !cpl_evt_valid_o && !swr_valid_o)

endmodule : jice_wdma_job
