// Queue scheduler of Jerez-ICE.
//
// fetch (queue indices, descriptor prefetch into the prefetch buffer RAM, WRR selection), decode
// (buffer read-out, descriptor checks), list (gather and scatter list walks of up to IssueWindow
// jobs at once, started by decode) and issue (job, write job and segments, in one global order)
// in a pipeline. Read requests of the list walker take priority over descriptor prefetch into a
// two-entry request FIFO. Read data of clients
// RD_DESC and RD_LIST is always accepted (rd_data_ready_o = 1): both requesters reserve the space
// for their data before they request it.
// Latency of a compact job whose descriptor has landed: hand-over, DescBeats + 2 cycles of
// read-out and checks, one FIFO cycle, one issue cycle, one output FIFO cycle (about 9 cycles at
// 128 bits). Throughput: one descriptor per DescBeats cycles out of the prefetch buffer.
// The inline port's strict priority is applied in the crypto core, not here.
// idle_o: no descriptor read outstanding, no job taken and not completed, nothing to hand over.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_sched_types.svh"
module jice_sched
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_job_t = `JICE_JOB_T(Cfg),
  localparam type jice_wjob_t = `JICE_WJOB_T(Cfg),
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_sched_pop_t = `JICE_SCHED_POP_T(Cfg),
  localparam type jice_sched_desc_t = `JICE_SCHED_DESC_T(Cfg),
  localparam type jice_sched_walk_t = `JICE_SCHED_WALK_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg),
  localparam int unsigned SlotWidth = jice_sched_slot_width(Cfg.PrefetchDepth),
  localparam int unsigned DescBeats = jice_sched_desc_beats(Cfg.DataWidth),
  // Prefetch buffer address {queue, slot, beat}
  localparam int unsigned PfRamAddrWidth = QueueWidth + SlotWidth + $clog2(DescBeats),
  localparam int unsigned PfRamDepth = 2 ** PfRamAddrWidth
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                test_en_i,  // opens the clock gates for scan
  // configuration and status (from and to the register file)
  input  logic                global_enable_i,
  input  jice_qcfg_t          qcfg_i   [NumQueues],
  input  logic [IdxWidth-1:0] qprod_i  [NumQueues],
  input  logic                qflush_i [NumQueues],
  output jice_qstat_t         qstat_o  [NumQueues],
  // strict-priority request of the inline port
  // read requests (descriptors and lists) and their data
  output logic                rd_req_valid_o,
  input  logic                rd_req_ready_i,
  output jice_rd_req_t        rd_req_o,
  input  logic                rd_data_valid_i,
  output logic                rd_data_ready_o,
  input  jice_rd_data_t       rd_data_i,
  // formatter: jobs and read segments
  output logic                job_valid_o,
  input  logic                job_ready_i,
  output jice_job_t           job_o,
  output logic                rseg_valid_o,
  input  logic                rseg_ready_i,
  output jice_seg_t           rseg_o,
  // write DMA: write jobs and output segments
  output logic                wjob_valid_o,
  input  logic                wjob_ready_i,
  output jice_wjob_t          wjob_o,
  output logic                wseg_valid_o,
  input  logic                wseg_ready_i,
  output jice_seg_t           wseg_o,
  // completion events from the write DMA, always accepted
  input  logic                cpl_evt_valid_i,
  input  jice_cpl_evt_t       cpl_evt_i,
  // completion record write requests from the write DMA (queue of each), always accepted
  input  logic                rec_req_valid_i,
  input  logic [QueueWidth-1:0] rec_req_qid_i,
  // scheduler idle
  output logic                idle_o
);

  // fetch to decode
  logic                      pop_valid;
  logic                      pop_ready;
  jice_sched_pop_t           pop;
  // prefetch buffer
  logic                      pf_wr_en;
  logic [PfRamAddrWidth-1:0] pf_wr_addr;
  logic [DataWidth-1:0]      pf_wr_data;
  logic                      pf_rd_en;
  logic [PfRamAddrWidth-1:0] pf_rd_addr;
  logic [DataWidth-1:0]      pf_rd_data;
  // decode to issue
  logic                      dec_valid;
  logic                      dec_ready;
  jice_sched_desc_t          dec;
  logic                      dec_empty;
  // decode to list walker, list walker to issue
  logic                      walk_valid;
  jice_sched_walk_t          walk;
  logic                      lres_valid;
  logic                      lres_ready;
  jice_sched_lres_t          lres;
  logic                      lrseg_valid;
  logic                      lrseg_ready;
  jice_seg_t                 lrseg;
  logic                      lwseg_valid;
  logic                      lwseg_ready;
  jice_seg_t                 lwseg;
  logic                      list_busy;
  // read requests
  logic                      freq_valid;
  logic                      freq_ready;
  jice_rd_req_t              freq;
  logic                      lreq_valid;
  logic                      lreq_ready;
  jice_rd_req_t              lreq;
  logic                      rq_in_valid;
  logic                      rq_in_ready;
  jice_rd_req_t              rq_in;
  // read data
  logic                      desc_data_valid;
  logic                      list_data_valid;
  logic                      fetch_idle;

  // ---------------------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------------------
  jice_sched_fetch #(
    .Cfg(Cfg)
  ) u_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .global_enable_i(global_enable_i),
    .qcfg_i         (qcfg_i),
    .qprod_i        (qprod_i),
    .qflush_i       (qflush_i),
    .qstat_o        (qstat_o),
    .req_valid_o    (freq_valid),
    .req_ready_i    (freq_ready),
    .req_o          (freq),
    .data_valid_i   (desc_data_valid),
    .data_i         (rd_data_i),
    .pf_wr_en_o     (pf_wr_en),
    .pf_wr_addr_o   (pf_wr_addr),
    .pf_wr_data_o   (pf_wr_data),
    .pop_valid_o    (pop_valid),
    .pop_ready_i    (pop_ready),
    .pop_o          (pop),
    .cpl_evt_valid_i(cpl_evt_valid_i),
    .cpl_evt_i      (cpl_evt_i),
    .rec_req_valid_i(rec_req_valid_i),
    .rec_req_qid_i  (rec_req_qid_i),
    .idle_o         (fetch_idle)
  );

  jice_ram_2p #(
    .Depth(PfRamDepth),
    .Width(DataWidth)
  ) u_pf_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (pf_wr_en),
    .wr_addr_i(pf_wr_addr),
    .wr_data_i(pf_wr_data),
    .rd_en_i  (pf_rd_en),
    .rd_addr_i(pf_rd_addr),
    .rd_data_o(pf_rd_data)
  );

  jice_sched_decode #(
    .Cfg(Cfg)
  ) u_decode (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .pop_valid_i (pop_valid),
    .pop_ready_o (pop_ready),
    .pop_i       (pop),
    .hold_i      (1'b0),
    .pf_rd_en_o  (pf_rd_en),
    .pf_rd_addr_o(pf_rd_addr),
    .pf_rd_data_i(pf_rd_data),
    .dec_valid_o (dec_valid),
    .dec_ready_i (dec_ready),
    .dec_o       (dec),
    .walk_valid_o(walk_valid),
    .walk_o      (walk),
    .empty_o     (dec_empty)
  );

  // Ring size of each queue, for the completion phase of issue
  logic [RingLog2Width-1:0] ring_log2[NumQueues];
  for (genvar q = 0; q < NumQueues; q++) begin : g_ring_log2
    assign ring_log2[q] = qcfg_i[q].ring_log2;
  end

  jice_sched_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .test_en_i    (test_en_i),
    .ring_log2_i  (ring_log2),
    .dec_valid_i  (dec_valid),
    .dec_ready_o  (dec_ready),
    .dec_i        (dec),
    .lres_valid_i (lres_valid),
    .lres_ready_o (lres_ready),
    .lres_i       (lres),
    .lrseg_valid_i(lrseg_valid),
    .lrseg_ready_o(lrseg_ready),
    .lrseg_i      (lrseg),
    .lwseg_valid_i(lwseg_valid),
    .lwseg_ready_o(lwseg_ready),
    .lwseg_i      (lwseg),
    .job_valid_o  (job_valid_o),
    .job_ready_i  (job_ready_i),
    .job_o        (job_o),
    .rseg_valid_o (rseg_valid_o),
    .rseg_ready_i (rseg_ready_i),
    .rseg_o       (rseg_o),
    .wjob_valid_o (wjob_valid_o),
    .wjob_ready_i (wjob_ready_i),
    .wjob_o       (wjob_o),
    .wseg_valid_o (wseg_valid_o),
    .wseg_ready_i (wseg_ready_i),
    .wseg_o       (wseg_o)
  );

  jice_sched_list #(
    .Cfg(Cfg)
  ) u_list (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .walk_valid_i(walk_valid),
    .walk_i      (walk),
    .res_valid_o (lres_valid),
    .res_ready_i (lres_ready),
    .res_o       (lres),
    .rseg_valid_o(lrseg_valid),
    .rseg_ready_i(lrseg_ready),
    .rseg_o      (lrseg),
    .wseg_valid_o(lwseg_valid),
    .wseg_ready_i(lwseg_ready),
    .wseg_o      (lwseg),
    .req_valid_o (lreq_valid),
    .req_ready_i (lreq_ready),
    .req_o       (lreq),
    .data_valid_i(list_data_valid),
    .data_i      (rd_data_i),
    .busy_o      (list_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Read requests: list walker first (it holds the issue of the job in order), then prefetch
  // ---------------------------------------------------------------------------------------------
  assign rq_in_valid = lreq_valid || freq_valid;
  assign rq_in       = lreq_valid ? lreq : freq;
  assign lreq_ready  = rq_in_ready;
  assign freq_ready  = rq_in_ready && !lreq_valid;

  jice_fifo #(
    .T    (jice_rd_req_t),
    .Depth(2)
  ) u_rd_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rq_in_valid),
    .in_ready_o (rq_in_ready),
    .in_data_i  (rq_in),
    .out_valid_o(rd_req_valid_o),
    .out_ready_i(rd_req_ready_i),
    .out_data_o (rd_req_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------------------------
  // Read data routing by client
  // ---------------------------------------------------------------------------------------------
  assign rd_data_ready_o = 1'b1;
  assign desc_data_valid = rd_data_valid_i && (rd_data_i.client == RD_DESC);
  assign list_data_valid = rd_data_valid_i && (rd_data_i.client == RD_LIST);

  // ---------------------------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------------------------
  assign idle_o = fetch_idle && dec_empty && !list_busy;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(RdDataClient_A, !rd_data_valid_i || (rd_data_i.client inside {RD_DESC, RD_LIST}))
`ifndef JICE_NO_ASSERT
  logic rd_req_stall;
  logic rd_req_legal;
  assign rd_req_stall = rd_req_valid_o && !rd_req_ready_i;
  assign rd_req_legal = (rd_req_o.len != '0) && rd_req_o.last &&
                        (rd_req_o.client inside {RD_DESC, RD_LIST});
`endif
  `JICE_ASSERT(RdReqHold_A, rd_req_stall |=> rd_req_valid_o && $stable(rd_req_o))
  `JICE_ASSERT(JobHold_A, job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o))
  `JICE_ASSERT(RsegHold_A, rseg_valid_o && !rseg_ready_i |=> rseg_valid_o && $stable(rseg_o))
  `JICE_ASSERT(WjobHold_A, wjob_valid_o && !wjob_ready_i |=> wjob_valid_o && $stable(wjob_o))
  `JICE_ASSERT(WsegHold_A, wseg_valid_o && !wseg_ready_i |=> wseg_valid_o && $stable(wseg_o))
  `JICE_ASSERT(RdReqLegal_A, !rd_req_valid_o || rd_req_legal)
  `JICE_ASSERT(SegLenLegal_A, !(rseg_valid_o && rseg_ready_i) || (rseg_o.len != '0))
  `JICE_ASSERT(WsegLenLegal_A, !(wseg_valid_o && wseg_ready_i) || (wseg_o.len != '0))

endmodule : jice_sched
