// AXI4 write DMA: writes each job's output blocks across its output segments, then its tag, then
// its completion record, and reports the completion after the record's write response.
//
// Units: jice_wdma_job (job table, tag and completion stages, B bookkeeping), jice_wdma_agen
// (segments to bursts: AW commands and data-path commands), jice_wdma_wdata (downsizer and
// realignment, one W beat per cycle), jice_wdma_wbuf (burst buffer: a data AW waits until all its
// beats are buffered), jice_wdma_short_wr (tag and completion bursts), jice_wdma_axi (AW commit, W
// order, B pairing; every write uses AWID 0 so B returns in AW order). Jobs overlap: job N+1's data
// bursts go out while job N waits for B responses; completions are written in job order, each after
// every data and tag write of its job is acknowledged. Latency (no stalls): last output block at
// oblk_i in cycle t -> its burst's AW valid in t+5, its W beat at w_o in t+6; the last data or tag
// B of the job at b_i in cycle u -> completion AW valid in u+5; completion B in cycle v ->
// cpl_evt_valid_o in v+1; rec_req_valid_o pulses one cycle after a record's request, before its AW
// and W. Handshakes: wjob, seg, oblk, jres, AW and W are valid/ready; b_ready_o is
// constant 1; cpl_evt_valid_o and stale_rsp_o (a dropped B response) are one-cycle pulses without
// ready. Configuration: Cfg.DataWidth (bus bits), Cfg.MaxJobs (job table of 2 x MaxJobs slots),
// Cfg.NumQueues (queue field of the write jobs and events).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_wdma_types.svh"
module jice_wdma
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg),
  localparam type jice_wjob_t = `JICE_WJOB_T(Cfg),
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg),
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t),
  localparam type jice_wdma_w_cmd_t = `JICE_WDMA_W_CMD_T(Cfg),
  localparam type jice_wdma_short_req_t = `JICE_WDMA_SHORT_REQ_T(jice_wdma_seq_t),
  localparam type jice_wdma_brec_t = `JICE_WDMA_BREC_T(jice_wdma_seq_t)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,  // opens the clock gates for scan
  // Write jobs and output segments from the scheduler, in job order
  input  logic          wjob_valid_i,
  output logic          wjob_ready_o,
  input  jice_wjob_t    wjob_i,
  // AWPROT of each queue's writes (Q_PROT; static while the queue has jobs)
  input  logic [2:0]    qprot_i [Cfg.NumQueues],
  input  logic          seg_valid_i,
  output logic          seg_ready_o,
  input  jice_seg_t     seg_i,
  // Output blocks and job results from the crypto core, in job order
  input  logic          oblk_valid_i,
  output logic          oblk_ready_o,
  input  jice_oblk_t    oblk_i,
  input  logic          jres_valid_i,
  output logic          jres_ready_o,
  input  jice_jres_t    jres_i,
  // Completion events to the scheduler
  output logic          cpl_evt_valid_o,
  output jice_cpl_evt_t cpl_evt_o,
  // completion record write requested, with its queue (one pulse per record, no ready)
  output logic          rec_req_valid_o,
  output logic [jice_queue_width(Cfg)-1:0] rec_req_qid_o,
  // AXI4 write channels
  output logic          aw_valid_o,
  input  logic          aw_ready_i,
  output jice_axi_ax_t  aw_o,
  output logic          w_valid_o,
  input  logic          w_ready_i,
  output jice_axi_w_t   w_o,
  input  logic          b_valid_i,
  output logic          b_ready_o,
  input  jice_axi_b_t   b_i,
  // One pulse per dropped B response (no burst waiting for it)
  output logic          stale_rsp_o,
  // No job in flight, nothing buffered or outstanding
  output logic          idle_o
);

  `JICE_STATIC_ASSERT(DataWidthLegal_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")
  // The job table pointers wrap at 2 x MaxJobs slots
  `JICE_STATIC_ASSERT(MaxJobsPow2_A, (Cfg.MaxJobs >= 1) && ((Cfg.MaxJobs & (Cfg.MaxJobs - 1)) == 0),
                      "Cfg.MaxJobs must be a power of two")
  // The queue number goes into the 8-bit QUEUE field of the completion record
  `JICE_STATIC_ASSERT(NumQueuesLegal_A, (Cfg.NumQueues >= 1) && (Cfg.NumQueues <= 256),
                      "Cfg.NumQueues must be 1..256")
  `JICE_STATIC_ASSERT(AddrWidthLegal_A, (AddrWidth >= 32) && (AddrWidth <= 64),
                      "AddrWidth must be 32..64")
  `JICE_STATIC_ASSERT(IdWidthLegal_A, IdWidth >= 1, "IdWidth must be at least 1")

  // Job tracker to address generator
  logic              ag_valid;
  logic              ag_ready;
  jice_wdma_seq_t    ag_seq;
  logic [SegCountWidth-1:0] ag_segs;
  // Address generator to bus side and data path
  logic              d_aw_valid;
  logic              d_aw_ready;
  jice_wdma_aw_cmd_t d_aw;
  logic [2:0]        slot_prot [jice_wdma_jobs(Cfg)];  // AWPROT of each job slot
  logic              d_cmd_valid;
  logic              d_cmd_ready;
  jice_wdma_w_cmd_t  d_cmd;
  // Data path to burst buffer, burst buffer to bus side
  logic              p_w_valid;
  logic              p_w_ready;
  jice_axi_w_t       p_w;
  logic              d_w_valid;
  logic              d_w_ready;
  jice_axi_w_t       d_w;
  logic              d_ready;
  logic              d_commit;
  // Job tracker to short-write formatter
  logic              short_req_valid;
  logic              short_req_ready;
  jice_wdma_short_req_t    short_req;
  // Short-write formatter to bus side
  logic              s_aw_valid;
  logic              s_aw_ready;
  jice_wdma_aw_cmd_t s_aw;
  logic              s_w_valid;
  logic              s_w_ready;
  jice_axi_w_t       s_w;
  // Bus side to job tracker
  logic              d_job_done;
  logic              bdone_valid;
  jice_wdma_brec_t   bdone;
  logic              bdone_err;
  // Idle of the parts
  logic              job_idle;
  logic              agen_idle;
  logic              wdata_idle;
  logic              wbuf_idle;
  logic              short_wr_idle;
  logic              axi_idle;

  jice_wdma_job #(
    .Cfg(Cfg)
  ) u_job (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .wjob_valid_i   (wjob_valid_i),
    .wjob_ready_o   (wjob_ready_o),
    .wjob_i         (wjob_i),
    .qprot_i        (qprot_i),
    .slot_prot_o    (slot_prot),
    .jres_valid_i   (jres_valid_i),
    .jres_ready_o   (jres_ready_o),
    .jres_i         (jres_i),
    .ag_valid_o     (ag_valid),
    .ag_ready_i     (ag_ready),
    .ag_seq_o       (ag_seq),
    .ag_segs_o      (ag_segs),
    .d_job_done_i   (d_job_done),
    .short_req_valid_o    (short_req_valid),
    .short_req_ready_i    (short_req_ready),
    .short_req_o          (short_req),
    .bdone_valid_i  (bdone_valid),
    .bdone_i        (bdone),
    .bdone_err_i    (bdone_err),
    .rec_req_valid_o(rec_req_valid_o),
    .rec_req_qid_o  (rec_req_qid_o),
    .cpl_evt_valid_o(cpl_evt_valid_o),
    .cpl_evt_o      (cpl_evt_o),
    .idle_o         (job_idle)
  );

  jice_wdma_agen #(
    .Cfg(Cfg)
  ) u_agen (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .job_valid_i(ag_valid),
    .job_ready_o(ag_ready),
    .job_seq_i  (ag_seq),
    .job_segs_i (ag_segs),
    .seg_valid_i(seg_valid_i),
    .seg_ready_o(seg_ready_o),
    .seg_i      (seg_i),
    .aw_valid_o (d_aw_valid),
    .aw_ready_i (d_aw_ready),
    .aw_o       (d_aw),
    .w_valid_o  (d_cmd_valid),
    .w_ready_i  (d_cmd_ready),
    .w_o        (d_cmd),
    .idle_o     (agen_idle)
  );

  jice_wdma_wdata #(
    .Cfg(Cfg)
  ) u_wdata (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .test_en_i    (test_en_i),
    .oblk_valid_i (oblk_valid_i),
    .oblk_ready_o (oblk_ready_o),
    .oblk_i       (oblk_i),
    .cmd_valid_i  (d_cmd_valid),
    .cmd_ready_o  (d_cmd_ready),
    .cmd_i        (d_cmd),
    .beat_valid_o (p_w_valid),
    .beat_ready_i (p_w_ready),
    .beat_o       (p_w),
    .idle_o       (wdata_idle)
  );

  jice_wdma_wbuf #(
    .Cfg(Cfg)
  ) u_wbuf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .test_en_i     (test_en_i),
    .beat_valid_i  (p_w_valid),
    .beat_ready_o  (p_w_ready),
    .beat_i        (p_w),
    .beat_valid_o  (d_w_valid),
    .beat_ready_i  (d_w_ready),
    .beat_o        (d_w),
    .burst_ready_o (d_ready),
    .burst_commit_i(d_commit),
    .idle_o        (wbuf_idle)
  );

  jice_wdma_short_wr #(
    .Cfg(Cfg)
  ) u_short_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .req_valid_i (short_req_valid),
    .req_ready_o (short_req_ready),
    .req_i       (short_req),
    .aw_valid_o  (s_aw_valid),
    .aw_ready_i  (s_aw_ready),
    .aw_o        (s_aw),
    .beat_valid_o(s_w_valid),
    .beat_ready_i(s_w_ready),
    .beat_o      (s_w),
    .idle_o      (short_wr_idle)
  );

  jice_wdma_axi #(
    .Cfg(Cfg)
  ) u_axi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .test_en_i    (test_en_i),
    .d_aw_valid_i (d_aw_valid),
    .d_aw_ready_o (d_aw_ready),
    .d_aw_i       (d_aw),
    .d_ready_i    (d_ready),
    .d_commit_o   (d_commit),
    .s_aw_valid_i (s_aw_valid),
    .s_aw_ready_o (s_aw_ready),
    .s_aw_i       (s_aw),
    .slot_prot_i  (slot_prot),
    .d_w_valid_i  (d_w_valid),
    .d_w_ready_o  (d_w_ready),
    .d_w_i        (d_w),
    .s_w_valid_i  (s_w_valid),
    .s_w_ready_o  (s_w_ready),
    .s_w_i        (s_w),
    .d_job_done_o (d_job_done),
    .bdone_valid_o(bdone_valid),
    .bdone_o      (bdone),
    .bdone_err_o  (bdone_err),
    .aw_valid_o   (aw_valid_o),
    .aw_ready_i   (aw_ready_i),
    .aw_o         (aw_o),
    .w_valid_o    (w_valid_o),
    .w_ready_i    (w_ready_i),
    .w_o          (w_o),
    .b_valid_i    (b_valid_i),
    .b_ready_o    (b_ready_o),
    .b_i          (b_i),
    .stale_rsp_o  (stale_rsp_o),
    .idle_o       (axi_idle)
  );

  assign idle_o = job_idle && agen_idle && wdata_idle && wbuf_idle && short_wr_idle && axi_idle;

  // -------------------------------------------------------------------------------------------
  // Assertions on the unit ports (AXI4 rules are checked in jice_wdma_axi)
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(CplEvtValidKnown_A, cpl_evt_valid_o)
  `JICE_ASSERT_KNOWN(AwValidKnown_A, aw_valid_o)
  `JICE_ASSERT_KNOWN(WValidKnown_A, w_valid_o)
  `JICE_ASSERT(IdleNoEvent_A, idle_o |-> !cpl_evt_valid_o && !aw_valid_o && !w_valid_o)
  `JICE_ASSERT(BReady_A, b_ready_o)

endmodule : jice_wdma
