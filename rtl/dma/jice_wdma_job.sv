// Write DMA job tracker: the job table, the tag and completion stages, and the write-response
// bookkeeping, all in job order.
//
// Five pointers walk the job table in order: alloc (job accepted), ag (header taken by the
// address generator), tag_ptr (job result taken, tag write requested), cpl_ptr (completion
// requested), retire_ptr (completion acknowledged, slot freed). Tag stage: waits for the job
// result and, for a job with data, for the commit of its last data burst; a job with a due tag
// (tag_wr, ST_OK, tag_len not 0) and data also waits for the B response of its last data burst
// (B returns in AW order), then writes the tag only when none of its data writes failed.
// Completion stage: waits for the B responses of the job's last data and tag bursts, then
// requests the completion record (its PHASE from the write job; rec_req_valid_o pulses with its
// queue in the next cycle); the record's B response pulses the event. Completion fields sit in a
// RAM read ahead for that stage, the rest in flop tables.
// Completion status: the result's status when neither ST_OK nor ST_AUTH_FAIL, else ST_WR_ERR
// when a data or tag write returned SLVERR or DECERR, else the result's status.
// Latency: result in cycle t, data Bs in -> tag request at short_req_o in t+2; last data B of a
// job with a due tag in cycle u, result waiting -> tag request in u+2; last B of the job in
// cycle u -> completion request in u+2; completion B in cycle v -> cpl_evt_valid_o in v+1.
// Handshakes: wjob, jres, ag and short_req are valid/ready; bdone_i and cpl_evt_o have no ready.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_wdma_types.svh"
module jice_wdma_job
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_wjob_t = `JICE_WJOB_T(Cfg),
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg),
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_short_req_t = `JICE_WDMA_SHORT_REQ_T(jice_wdma_seq_t),
  localparam type jice_wdma_brec_t = `JICE_WDMA_BREC_T(jice_wdma_seq_t)
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            test_en_i,  // opens the clock gates for scan
  // Write jobs from the scheduler
  input  logic            wjob_valid_i,
  output logic            wjob_ready_o,
  input  jice_wjob_t      wjob_i,
  // AWPROT of each queue (Q_PROT), captured per job slot at acceptance
  input  logic [2:0]      qprot_i    [Cfg.NumQueues],
  output logic [2:0]      slot_prot_o[jice_wdma_jobs(Cfg)],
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
  output logic            short_req_valid_o,
  input  logic            short_req_ready_i,
  output jice_wdma_short_req_t  short_req_o,
  // Records of bursts whose B response arrived
  input  logic            bdone_valid_i,
  input  jice_wdma_brec_t bdone_i,
  input  logic            bdone_err_i,
  // Completion record write requested (a pulse per record, in job order, before its AW and W)
  output logic            rec_req_valid_o,
  output logic [jice_queue_width(Cfg)-1:0] rec_req_qid_o,
  // Completion events
  output logic            cpl_evt_valid_o,
  output jice_cpl_evt_t   cpl_evt_o,
  // No job in flight
  output logic            idle_o
);

  localparam int unsigned QueueWidth = jice_queue_width(Cfg);
  // Job table slots (jobs from write-job acceptance to the completion event); the job pointers
  // carry one wrap bit above the table index
  localparam int unsigned WdmaJobs = jice_wdma_jobs(Cfg);
  localparam int unsigned SeqWidth = jice_wdma_seq_width(Cfg);
  localparam int unsigned SeqPtrWidth = SeqWidth + 1;
  localparam int unsigned JresDepth = jice_wdma_jres_depth(Cfg);
  localparam int unsigned JresCntWidth = $clog2(JresDepth + 1);

  `JICE_STATIC_ASSERT(WdmaJobsPow2_A, (WdmaJobs >= 2) && ((WdmaJobs & (WdmaJobs - 1)) == 0),
                      "Cfg.MaxJobs must be a power of two (WdmaJobs = 2 x MaxJobs)")

  typedef logic [SeqPtrWidth-1:0] ptr_t;

  // The write-job fields, split by the stage that reads them (each table has one reader)
  // Tag write, read by the tag stage
  typedef struct packed {
    logic [AddrWidth-1:0] tag_ptr;
    logic [4:0]           tag_len;
    logic                 tag_wr;
  } jice_wdma_tag_info_t;

  // Completion record fields, read by the completion stage (RAM)
  typedef struct packed {
    logic [QueueWidth-1:0] qid;
    logic [IdxWidth-1:0]   idx;
    logic [31:0]           cookie;
    logic [AddrWidth-1:0]  cpl_addr;
    logic                  irq;
    logic                  phase;
  } jice_wdma_cpl_info_t;

  // Completion event fields, written by the completion stage and read at the completion's B
  typedef struct packed {
    logic [QueueWidth-1:0] qid;
    logic [IdxWidth-1:0]   idx;
    jice_status_e          status;
    jice_mal_e             detail;
    logic                  irq;
  } jice_wdma_evt_info_t;

  localparam int unsigned CplInfoWidth = $bits(jice_wdma_cpl_info_t);

  // Job table
  logic [3:0]          segs_q      [WdmaJobs];  // output segments (address generator)
  jice_wdma_tag_info_t tag_info_q  [WdmaJobs];  // tag stage
  jice_wdma_tag_info_t tag_info_in;
  jice_status_e        res_status_q[WdmaJobs];  // job result, written by T, read by C
  jice_mal_e           res_detail_q[WdmaJobs];
  jice_wdma_evt_info_t evt_info_q  [WdmaJobs];  // written by C, read at the completion's B
  logic [WdmaJobs-1:0] has_data_d;              // the job has output segments
  logic [WdmaJobs-1:0] has_data_q;
  logic [WdmaJobs-1:0] tag_sent_d;              // a tag write was issued for the job
  logic [WdmaJobs-1:0] tag_sent_q;
  logic [WdmaJobs-1:0] err_d;                   // a data or tag write returned an error
  logic [WdmaJobs-1:0] err_q;
  logic [WdmaJobs-1:0] data_b_done_d;               // B of the last data burst processed
  logic [WdmaJobs-1:0] data_b_done_q;
  logic [WdmaJobs-1:0] tag_b_done_d;                // B of the last tag burst processed
  logic [WdmaJobs-1:0] tag_b_done_q;

  // Completion fields RAM: written at acceptance, read ahead for the job at the completion pointer
  jice_wdma_cpl_info_t cpl_info_in;
  jice_wdma_cpl_info_t cpl_info;                // RAM output
  logic [CplInfoWidth-1:0] cpl_info_raw;
  logic                cpl_rd_en;
  ptr_t                cpl_rd_ptr;              // job whose fields are read
  logic                cpl_info_ok_d;           // the RAM output holds the job at cpl_ptr
  logic                cpl_info_ok_q;

  // Pointers
  ptr_t           alloc_d;
  ptr_t           alloc_q;
  ptr_t           ag_d;
  ptr_t           ag_q;
  ptr_t           tag_ptr_d;
  ptr_t           tag_ptr_q;
  ptr_t           cpl_ptr_d;
  ptr_t           cpl_ptr_q;
  ptr_t           retire_ptr_d;
  ptr_t           retire_ptr_q;
  jice_wdma_seq_t alloc_idx;
  jice_wdma_seq_t ag_idx;
  jice_wdma_seq_t tag_idx;
  jice_wdma_seq_t cpl_idx;
  jice_wdma_seq_t retire_idx;
  logic           accept;

  // Job results
  logic                    jr_valid;
  logic                    jr_ready;
  // The result's job tag belongs to the formatter; results pair with jobs by order here
  /* verilator lint_off UNUSEDSIGNAL */
  jice_jres_t              jr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JresCntWidth-1:0] jr_count;

  // Data bursts committed for jobs the tag stage has not passed yet
  ptr_t data_done_cnt_d;
  ptr_t data_done_cnt_q;

  // tag stage
  jice_wdma_tag_info_t tag_job_info;
  logic           tag_avail;
  logic           tag_job_has_data;
  logic           tag_due;
  logic           tag_cond;
  logic           tag_write;
  logic           tag_grant;
  logic           tag_fire;

  // completion stage
  logic           cpl_avail;
  logic           cpl_cond;
  logic           cpl_fire;
  jice_status_e   cpl_status;
  jice_mal_e      cpl_detail;
  logic [127:0]   cpl_rec;
  jice_wdma_evt_info_t cpl_evt;

  // Request register
  logic           short_req_load_ok;
  logic           short_req_valid_d;
  logic           short_req_valid_q;
  jice_wdma_short_req_t short_req_d;
  jice_wdma_short_req_t short_req_q;

  // Completion event
  jice_wdma_evt_info_t retire_info;
  logic          cpl_b_last;       // B of a completion record's last burst
  logic          cpl_b_first;  // B of the first burst of a record split at a 4 KiB boundary
  logic          cpl_err_d;    // error response on that first burst
  logic          cpl_err_q;
  logic          evt_valid_d;
  logic          evt_valid_q;
  jice_cpl_evt_t evt_d;
  jice_cpl_evt_t evt_q;

  assign alloc_idx = alloc_q[SeqWidth-1:0];
  assign ag_idx    = ag_q[SeqWidth-1:0];
  assign tag_idx     = tag_ptr_q[SeqWidth-1:0];
  assign cpl_idx     = cpl_ptr_q[SeqWidth-1:0];
  assign retire_idx     = retire_ptr_q[SeqWidth-1:0];

  // -------------------------------------------------------------------------------------------
  // Allocation: the write-job fields go to the table of the stage that reads them
  // -------------------------------------------------------------------------------------------
  // Full when alloc is one lap ahead of retire_ptr
  assign wjob_ready_o = (alloc_q != {~retire_ptr_q[SeqWidth], retire_ptr_q[SeqWidth-1:0]});
  assign accept       = wjob_valid_i && wjob_ready_o;

  always_comb begin
    tag_info_in         = '0;
    tag_info_in.tag_ptr = wjob_i.tag_ptr;
    tag_info_in.tag_len = wjob_i.tag_len;
    tag_info_in.tag_wr  = wjob_i.tag_wr;
  end

  // Segment count, tag fields and AWPROT of each slot (61 bits), clocked only when the slot is
  // taken
  for (genvar j = 0; j < WdmaJobs; j++) begin : g_alloc_slot
    logic                alloc_en;
    logic                alloc_clk;
    logic [3:0]          slot_segs_q;
    jice_wdma_tag_info_t slot_tag_info_q;
    logic [2:0]          slot_prot_q;

    assign alloc_en = accept && (alloc_idx == jice_wdma_seq_t'(j));

    jice_clk_gate u_alloc_cg (
      .clk_i    (clk_i),
      .en_i     (alloc_en),
      .test_en_i(test_en_i),
      .clk_o    (alloc_clk)
    );

    always_ff @(posedge alloc_clk) begin
      slot_segs_q     <= wjob_i.dst_segs;
      slot_tag_info_q <= tag_info_in;
      slot_prot_q     <= qprot_i[wjob_i.qid];
    end

    // The slot's AWPROT, for every AW of the job (data, tag, completion) until the slot is free
    assign slot_prot_o[j] = slot_prot_q;

    assign segs_q[j]     = slot_segs_q;
    assign tag_info_q[j] = slot_tag_info_q;
  end

  always_comb begin
    cpl_info_in          = '0;
    cpl_info_in.qid      = wjob_i.qid;
    cpl_info_in.idx      = wjob_i.idx;
    cpl_info_in.cookie   = wjob_i.cookie;
    cpl_info_in.cpl_addr = wjob_i.cpl_addr;
    cpl_info_in.irq      = wjob_i.irq;
    cpl_info_in.phase    = wjob_i.cpl_phase;
  end

  // Address-generator port
  assign ag_valid_o = (ag_q != alloc_q);
  assign ag_seq_o   = ag_idx;
  assign ag_segs_o  = segs_q[ag_idx];

  // -------------------------------------------------------------------------------------------
  // tag stage: job result and tag write
  // -------------------------------------------------------------------------------------------
  // Results of jobs waiting for their data responses (about one write response round trip each)
  jice_fifo #(
    .T    (jice_jres_t),
    .Depth(JresDepth)
  ) u_jres_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (jres_valid_i),
    .in_ready_o (jres_ready_o),
    .in_data_i  (jres_i),
    .out_valid_o(jr_valid),
    .out_ready_i(jr_ready),
    .out_data_o (jr),
    .count_o    (jr_count)
  );

  assign tag_job_info     = tag_info_q[tag_idx];
  assign tag_avail    = (tag_ptr_q != ag_q);
  assign tag_job_has_data = has_data_q[tag_idx];
  assign tag_due  = tag_job_info.tag_wr && (jr.status == ST_OK) && (tag_job_info.tag_len != 5'd0);
  // The job takes its result after its last data burst has been committed to AW; a job with a
  // due tag also waits for the B of that burst. Responses return in AW order, so err_q then
  // holds every data response of the job (set in the same cycle as data_b_done_q): a tag that would
  // vouch for output not in memory is never written (no AW, no W) and the job ends with
  // ST_WR_ERR. Later jobs keep committing data meanwhile; their results wait in the result FIFO.
  assign tag_cond     = tag_avail && jr_valid && (!tag_job_has_data || (data_done_cnt_q != '0)) &&
                      (!tag_job_has_data || !tag_due || data_b_done_q[tag_idx]);
  assign tag_write      = tag_due && !err_q[tag_idx];
  // Completion requests take the request register first
  assign tag_grant    = short_req_load_ok && !cpl_cond;
  assign tag_fire     = tag_cond && (!tag_write || tag_grant);
  assign jr_ready   = tag_fire;

  always_comb begin
    data_done_cnt_d = data_done_cnt_q;
    if (d_job_done_i && !(tag_fire && tag_job_has_data)) begin
      data_done_cnt_d = data_done_cnt_q + ptr_t'(1);
    end else if (!d_job_done_i && (tag_fire && tag_job_has_data)) begin
      data_done_cnt_d = data_done_cnt_q - ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_fire) begin
      res_status_q[tag_idx] <= jr.status;
      res_detail_q[tag_idx] <= jr.detail;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Completion fields RAM. The read for the job at cpl_ptr is issued once that job has been written
  // (its slot is behind alloc) and again for the next job when the completion stage fires, so that
  // back-to-back completions need no extra cycle. The job read is never the one written in the same
  // cycle: it is behind alloc, and a full lap behind only when the table is full (no acceptance).
  // -------------------------------------------------------------------------------------------
  assign cpl_rd_ptr    = cpl_fire ? (cpl_ptr_q + ptr_t'(1)) : cpl_ptr_q;
  assign cpl_rd_en     = (cpl_rd_ptr != alloc_q) && (cpl_fire || !cpl_info_ok_q);
  assign cpl_info_ok_d = cpl_fire ? cpl_rd_en : (cpl_info_ok_q || cpl_rd_en);

  jice_ram_2p #(
    .Depth(WdmaJobs),
    .Width(CplInfoWidth)
  ) u_cpl_info_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (accept),
    .wr_addr_i(alloc_idx),
    .wr_data_i(cpl_info_in),
    .rd_en_i  (cpl_rd_en),
    .rd_addr_i(cpl_rd_ptr[SeqWidth-1:0]),
    .rd_data_o(cpl_info_raw)
  );

  assign cpl_info = jice_wdma_cpl_info_t'(cpl_info_raw);

  // -------------------------------------------------------------------------------------------
  // completion stage: completion record once every data and tag write of the job is acknowledged
  // -------------------------------------------------------------------------------------------
  assign cpl_avail  = (cpl_ptr_q != tag_ptr_q);
  assign cpl_cond   = cpl_avail && cpl_info_ok_q &&
                      (!has_data_q[cpl_idx] || data_b_done_q[cpl_idx]) &&
                    (!tag_sent_q[cpl_idx] || tag_b_done_q[cpl_idx]);
  assign cpl_fire   = cpl_cond && short_req_load_ok;
  assign cpl_status = jice_wdma_cpl_status(res_status_q[cpl_idx], err_q[cpl_idx]);
  assign cpl_detail = (res_status_q[cpl_idx] != ST_OK) ? res_detail_q[cpl_idx] : MAL_NONE;

  always_comb begin
    cpl_rec = '0;
    cpl_rec[CplStatusLsb+:8]  = cpl_status;
    cpl_rec[CplDetailLsb+:8]  = cpl_detail;
    cpl_rec[CplQueueLsb+:8]   = 8'(cpl_info.qid);
    cpl_rec[CplPhaseBit]      = cpl_info.phase;
    cpl_rec[CplIdxLsb+:16]    = cpl_info.idx;
    cpl_rec[64+:32]           = cpl_info.cookie;
  end

  // The event of the job carries what its record says; no write of the job can change the
  // status after the completion stage (its data and tag responses are in)
  always_comb begin
    cpl_evt        = '0;
    cpl_evt.qid    = cpl_info.qid;
    cpl_evt.idx    = cpl_info.idx;
    cpl_evt.status = cpl_status;
    cpl_evt.detail = cpl_detail;
    cpl_evt.irq    = cpl_info.irq;
  end

  // Completion event fields of each slot (36 bits), clocked only when the slot's completion is
  // requested
  for (genvar j = 0; j < WdmaJobs; j++) begin : g_evt_slot
    logic                evt_info_en;
    logic                evt_info_clk;
    jice_wdma_evt_info_t slot_evt_info_q;

    assign evt_info_en = cpl_fire && (cpl_idx == jice_wdma_seq_t'(j));

    jice_clk_gate u_evt_info_cg (
      .clk_i    (clk_i),
      .en_i     (evt_info_en),
      .test_en_i(test_en_i),
      .clk_o    (evt_info_clk)
    );

    always_ff @(posedge evt_info_clk) begin
      slot_evt_info_q <= cpl_evt;
    end

    assign evt_info_q[j] = slot_evt_info_q;
  end

  // -------------------------------------------------------------------------------------------
  // Request register towards the short-write formatter
  // -------------------------------------------------------------------------------------------
  assign short_req_load_ok = !short_req_valid_q || short_req_ready_i;
  assign short_req_valid_o = short_req_valid_q;
  assign short_req_o       = short_req_q;

  always_comb begin
    short_req_valid_d = short_req_valid_q && !short_req_ready_i;
    short_req_d       = '0;  // loaded only through its clock gate (short_req_en)
    if (cpl_fire) begin
      short_req_valid_d  = 1'b1;
      short_req_d.kind   = WR_CPL;
      short_req_d.seq    = cpl_idx;
      short_req_d.addr   = cpl_info.cpl_addr;
      short_req_d.data   = cpl_rec;
      short_req_d.nbytes = BlkCntWidth'(CplBytes);
    end else if (tag_fire && tag_write) begin
      short_req_valid_d  = 1'b1;
      short_req_d.kind   = WR_TAG;
      short_req_d.seq    = tag_idx;
      short_req_d.addr   = tag_job_info.tag_ptr;
      short_req_d.data   = jr.tag;
      short_req_d.nbytes = BlkCntWidth'(tag_job_info.tag_len);
    end
  end

  // Short-write request register (tag or completion record), clocked only when it loads
  logic short_req_en;
  logic short_req_clk;

  assign short_req_en = cpl_fire || (tag_fire && tag_write);

  jice_clk_gate u_short_req_cg (
    .clk_i    (clk_i),
    .en_i     (short_req_en),
    .test_en_i(test_en_i),
    .clk_o    (short_req_clk)
  );

  always_ff @(posedge short_req_clk) begin
    short_req_q <= short_req_d;
  end

  // -------------------------------------------------------------------------------------------
  // Write responses: error and last-burst flags per job, completion events
  // -------------------------------------------------------------------------------------------
  // A record that crosses a 4 KiB boundary is two bursts; the event waits for the second
  assign cpl_b_last      = bdone_valid_i && (bdone_i.kind == WR_CPL) && bdone_i.last;
  assign cpl_b_first = bdone_valid_i && (bdone_i.kind == WR_CPL) && !bdone_i.last;

  always_comb begin
    cpl_err_d = cpl_err_q;
    if (cpl_b_first) begin
      cpl_err_d = cpl_err_q || bdone_err_i;
    end else if (cpl_b_last) begin
      cpl_err_d = 1'b0;
    end
  end

  always_comb begin
    err_d      = err_q;
    data_b_done_d  = data_b_done_q;
    tag_b_done_d   = tag_b_done_q;
    tag_sent_d = tag_sent_q;
    has_data_d = has_data_q;
    // The tag stage records whether the job's tag is written (its slot is allocated, so never the
    // slot being cleared below)
    if (tag_fire) begin
      tag_sent_d[tag_idx] = tag_write;
    end
    // A freed slot is taken again: clear its flags (no B of the slot's old job is outstanding)
    if (accept) begin
      err_d[alloc_idx]      = 1'b0;
      data_b_done_d[alloc_idx]  = 1'b0;
      tag_b_done_d[alloc_idx]   = 1'b0;
      tag_sent_d[alloc_idx] = 1'b0;
      has_data_d[alloc_idx] = (wjob_i.dst_segs != 4'd0);
    end
    if (bdone_valid_i && (bdone_i.kind != WR_CPL)) begin
      err_d[bdone_i.seq] = err_q[bdone_i.seq] || bdone_err_i;
      if (bdone_i.last && (bdone_i.kind == WR_DATA)) begin
        data_b_done_d[bdone_i.seq] = 1'b1;
      end
      if (bdone_i.last && (bdone_i.kind == WR_TAG)) begin
        tag_b_done_d[bdone_i.seq] = 1'b1;
      end
    end
  end

  assign retire_info = evt_info_q[retire_idx];

  // The event register loads only for a completion's B (its clock gate), so its next value
  // needs no hold path
  always_comb begin
    evt_valid_d   = cpl_b_last;
    evt_d         = '0;
    evt_d.qid     = retire_info.qid;
    evt_d.idx     = retire_info.idx;
    evt_d.status  = retire_info.status;
    evt_d.detail  = retire_info.detail;
    evt_d.irq     = retire_info.irq;
    evt_d.cpl_err = cpl_err_q || bdone_err_i;
  end

  assign cpl_evt_valid_o = evt_valid_q;
  assign cpl_evt_o       = evt_q;

  // Record request pulse: the short-write register loads the record in the same cycle, so its
  // AW and W follow this pulse
  logic                  rec_req_valid_q;
  logic [QueueWidth-1:0] rec_req_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_req_valid_q <= 1'b0;
      rec_req_qid_q   <= '0;
    end else begin
      rec_req_valid_q <= cpl_fire;
      if (cpl_fire) rec_req_qid_q <= cpl_info.qid;
    end
  end

  assign rec_req_valid_o = rec_req_valid_q;
  assign rec_req_qid_o   = rec_req_qid_q;

  // Completion event register (37 bits at zonal-gateway), clocked only for a completion's B
  logic evt_clk;

  jice_clk_gate u_evt_cg (
    .clk_i    (clk_i),
    .en_i     (cpl_b_last),
    .test_en_i(test_en_i),
    .clk_o    (evt_clk)
  );

  always_ff @(posedge evt_clk) begin
    evt_q <= evt_d;
  end

  // -------------------------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------------------------
  // Each pointer steps by one when its stage takes a job
  always_comb begin
    alloc_d = alloc_q + ptr_t'(accept);
    ag_d    = ag_q + ptr_t'(ag_valid_o && ag_ready_i);
    tag_ptr_d     = tag_ptr_q + ptr_t'(tag_fire);
    cpl_ptr_d     = cpl_ptr_q + ptr_t'(cpl_fire);
    retire_ptr_d     = retire_ptr_q + ptr_t'(cpl_b_last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      ag_q          <= '0;
      tag_ptr_q           <= '0;
      cpl_ptr_q           <= '0;
      retire_ptr_q           <= '0;
      data_done_cnt_q       <= '0;
      err_q         <= '0;
      data_b_done_q     <= '0;
      tag_b_done_q      <= '0;
      tag_sent_q    <= '0;
      has_data_q    <= '0;
      cpl_info_ok_q <= 1'b0;
      short_req_valid_q   <= 1'b0;
      evt_valid_q   <= 1'b0;
      cpl_err_q     <= 1'b0;
    end else begin
      alloc_q       <= alloc_d;
      ag_q          <= ag_d;
      tag_ptr_q           <= tag_ptr_d;
      cpl_ptr_q           <= cpl_ptr_d;
      retire_ptr_q           <= retire_ptr_d;
      data_done_cnt_q       <= data_done_cnt_d;
      err_q         <= err_d;
      data_b_done_q     <= data_b_done_d;
      tag_b_done_q      <= tag_b_done_d;
      tag_sent_q    <= tag_sent_d;
      has_data_q    <= has_data_d;
      cpl_info_ok_q <= cpl_info_ok_d;
      short_req_valid_q   <= short_req_valid_d;
      evt_valid_q   <= evt_valid_d;
      cpl_err_q     <= cpl_err_d;
    end
  end

  assign idle_o = (alloc_q == retire_ptr_q) && (jr_count == '0) && !short_req_valid_q &&
                  !evt_valid_q &&
                  (data_done_cnt_q == '0);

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
  `JICE_ASSERT(ShortReqStable_A,
               short_req_valid_o && !short_req_ready_i |=> short_req_valid_o && $stable(short_req_o
                                                                                         ))
  // retire_ptr <= cpl_ptr <= tag_ptr <= ag <= alloc, at most one lap apart
  `JICE_ASSERT(PointerOrder_A, ptr_dist(cpl_ptr_q, retire_ptr_q) + ptr_dist(tag_ptr_q, cpl_ptr_q
               ) + ptr_dist(ag_q, tag_ptr_q) + ptr_dist(alloc_q, ag_q) == ptr_dist(alloc_q,
                                                                                   retire_ptr_q))
  `JICE_ASSERT(PointerLap_A, ptr_dist(alloc_q, retire_ptr_q) <= WdmaJobs)
  `JICE_ASSERT(DataCreditNoWrap_A, !(d_job_done_i && (data_done_cnt_q == '1)))
  `JICE_ASSERT(DataCreditBound_A, 32'(data_done_cnt_q) <= ptr_dist(ag_q, tag_ptr_q))
  // 1..16 bytes: a GCM tag (4, 8, 12..16, checked at the formatter's job input) or a CMAC MAC
  `JICE_ASSERT(TagLenLegal_A, tag_fire && tag_write |-> jice_mac_len_ok(tag_job_info.tag_len))
  `JICE_ASSERT(TagLenMatch_A, tag_fire && tag_write |-> (jr.tag_len == tag_job_info.tag_len))
  `JICE_ASSERT(OneRequest_A, !(cpl_fire && tag_fire && tag_write))
  // A data or tag B belongs to a job whose completion is not requested yet (between cpl_ptr and
  // alloc); a completion B belongs to the oldest job (retire_ptr)
  `JICE_ASSERT(BdoneJobLive_A, bdone_valid_i && (bdone_i.kind != WR_CPL) |-> (seq_dist(
                               bdone_i.seq, cpl_idx) < ptr_dist(alloc_q, cpl_ptr_q)))
  `JICE_ASSERT(
    BdoneCplOrder_A,
    cpl_b_last || cpl_b_first |-> (bdone_i.seq == retire_idx) && (retire_ptr_q != cpl_ptr_q))
  `JICE_ASSERT(BdoneNotAlloc_A, accept && bdone_valid_i |-> (bdone_i.seq != alloc_idx))
  `JICE_ASSERT(TNotAlloc_A, accept && tag_fire |-> (tag_idx != alloc_idx))
  // A completion is requested only after the B responses of the job's writes
  `JICE_ASSERT(CplAfterData_A, cpl_fire && has_data_q[cpl_idx] |-> data_b_done_q[cpl_idx])
  `JICE_ASSERT(CplAfterTag_A, cpl_fire && tag_sent_q[cpl_idx] |-> tag_b_done_q[cpl_idx])
  // A tag is requested only after every data response of its job: no data B arrives for a job
  // whose tag was sent
  `JICE_ASSERT(TagAfterDataB_A,
               bdone_valid_i && (bdone_i.kind == WR_DATA) |-> !tag_sent_q[bdone_i.seq])
  // The completion fields are read only for an accepted job (the RAM wrapper checks that the
  // read never meets the write of its address)
  `JICE_ASSERT(CplReadWritten_A, cpl_rd_en |-> (cpl_rd_ptr != alloc_q) && (ptr_dist(
                                 alloc_q, cpl_rd_ptr) <= WdmaJobs))
  `JICE_ASSERT(IdleQuiet_A, idle_o |-> !cpl_evt_valid_o && !short_req_valid_o)

endmodule : jice_wdma_job
