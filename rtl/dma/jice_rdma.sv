// AXI4 read DMA: reads the segments of read streams over AR/R and returns each stream as packed
// words of DataWidth bits in request order.
//
// Pipeline: request spill register -> splitter (jice_rdma_split: 4 KiB and 16-beat bursts) ->
// command FIFO -> AR issue and reorder buffer (jice_rdma_rob: burst slots as ARIDs, beat credit,
// R in any ID order, drain in order) -> packer (jice_rdma_pack: gather realignment).
// A beat with SLVERR or DECERR delivers zeros and sets err on every word holding its bytes.
//
// Latency: request accepted in cycle t -> AR valid in t+4; R beat in cycle u -> first word on
// data_o in u+5 (one more when the stream's first word needs bytes of two beats).
// Throughput: one burst per cycle into AR, one R beat per cycle, one word per cycle out.
// Handshakes: req, data, ar are valid/ready with valid from registers; r_ready_o is constant 1
// (the reorder buffer reserves space for every beat at AR issue). An R beat with no burst of
// its ID waiting is dropped and pulses stale_rsp_o (after a reset of this engine alone).
// Configuration: Cfg.DataWidth (bus and word bits), Cfg.MaxReadBursts (outstanding bursts, one
// ARID each), Cfg.RobBeats (least reorder buffer depth in beats).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_rdma_types.svh"
module jice_rdma
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_rdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_r_t = `JICE_AXI_R_T(Cfg),
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_rdma_burst_t = `JICE_RDMA_BURST_T(Cfg),
  localparam type jice_rdma_cmd_t = `JICE_RDMA_CMD_T(jice_rdma_burst_t),
  localparam type jice_rdma_beat_t = `JICE_RDMA_BEAT_T(Cfg)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,  // opens the clock gates for scan
  // Read segments from the requester arbiter
  input  logic          req_valid_i,
  output logic          req_ready_o,
  input  jice_rd_req_t  req_i,
  // ARPROT of each queue's reads (Q_PROT; static while the queue has reads in flight)
  input  logic [2:0]    qprot_i [Cfg.NumQueues],
  // Packed stream words to the scheduler and the formatter
  output logic          data_valid_o,
  input  logic          data_ready_i,
  output jice_rd_data_t data_o,
  // AXI4 read address channel
  output logic          ar_valid_o,
  input  logic          ar_ready_i,
  output jice_axi_ax_t  ar_o,
  // AXI4 read data channel
  input  logic          r_valid_i,
  output logic          r_ready_o,
  input  jice_axi_r_t   r_i,
  // One pulse per dropped R beat (no burst of its ID waiting for it)
  output logic          stale_rsp_o,
  // Nothing outstanding or buffered
  output logic          idle_o
);

  localparam int unsigned CmdFifoDepth = 2;

  `JICE_STATIC_ASSERT(DataWidthLegal_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  localparam int unsigned CmdCntWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned QueueWidth = jice_queue_width(Cfg);

  jice_rdma_seg_t         req_in;
  logic                   seg_valid;
  logic                   seg_ready;
  jice_rdma_seg_t         seg;
  logic                   split_cmd_valid;
  logic                   split_cmd_ready;
  jice_rdma_cmd_t         split_cmd;
  logic                   cmd_valid;
  logic                   cmd_ready;
  jice_rdma_cmd_t         cmd;
  logic [CmdCntWidth-1:0] cmd_count;
  logic                   beat_valid;
  logic                   beat_ready;
  jice_rdma_beat_t        beat;
  logic                   split_idle;
  logic                   rob_idle;
  logic                   pack_idle;

  // Request register: cuts the paths from the requester arbiter. The page increment of the
  // segment's address is computed here, ahead of the splitter's load decision.
  assign req_in.req      = req_i;
  assign req_in.page_inc = req_i.addr[AddrWidth-1:PageOffWidth] + PageNumWidth'(1);

  jice_spill_reg #(
    .T(jice_rdma_seg_t)
  ) u_req_spill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (req_valid_i),
    .in_ready_o (req_ready_o),
    .in_data_i  (req_in),
    .out_valid_o(seg_valid),
    .out_ready_i(seg_ready),
    .out_data_o (seg)
  );

  jice_rdma_split #(
    .Cfg(Cfg)
  ) u_split (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .test_en_i     (test_en_i),
    .req_valid_i   (seg_valid),
    .req_ready_o   (seg_ready),
    .req_i         (seg.req),
    .req_page_inc_i(seg.page_inc),
    .req_prot_i    (qprot_i[QueueWidth'(seg.req.qid)]),
    .cmd_valid_o   (split_cmd_valid),
    .cmd_ready_i   (split_cmd_ready),
    .cmd_o         (split_cmd),
    .idle_o        (split_idle)
  );

  jice_fifo #(
    .T    (jice_rdma_cmd_t),
    .Depth(CmdFifoDepth)
  ) u_cmd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (split_cmd_valid),
    .in_ready_o (split_cmd_ready),
    .in_data_i  (split_cmd),
    .out_valid_o(cmd_valid),
    .out_ready_i(cmd_ready),
    .out_data_o (cmd),
    .count_o    (cmd_count)
  );

  jice_rdma_rob #(
    .Cfg(Cfg)
  ) u_rob (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .cmd_valid_i (cmd_valid),
    .cmd_ready_o (cmd_ready),
    .cmd_i       (cmd),
    .ar_valid_o  (ar_valid_o),
    .ar_ready_i  (ar_ready_i),
    .ar_o        (ar_o),
    .r_valid_i   (r_valid_i),
    .r_ready_o   (r_ready_o),
    .r_i         (r_i),
    .beat_valid_o(beat_valid),
    .beat_ready_i(beat_ready),
    .beat_o      (beat),
    .stale_rsp_o (stale_rsp_o),
    .idle_o      (rob_idle)
  );

  jice_rdma_pack #(
    .Cfg(Cfg)
  ) u_pack (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .beat_valid_i(beat_valid),
    .beat_ready_o(beat_ready),
    .beat_i      (beat),
    .data_valid_o(data_valid_o),
    .data_ready_i(data_ready_i),
    .data_o      (data_o),
    .idle_o      (pack_idle)
  );

  assign idle_o = !seg_valid && split_idle && (cmd_count == '0) && rob_idle && pack_idle;

  // -------------------------------------------------------------------------------------------
  // Assertions on the unit ports (the AXI4 rules are checked in jice_rdma_rob)
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(ReqLenNonZero_A, req_valid_i |-> (req_i.len != '0))
  `JICE_ASSERT(ReqQueueLegal_A, req_valid_i |-> (32'(req_i.qid) < Cfg.NumQueues))
  `JICE_ASSERT(ReqStable_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `JICE_ASSERT(DataStable_A, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_o))
  `JICE_ASSERT(ArStable_A, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o))
  `JICE_ASSERT(RReady_A, r_ready_o)
  `JICE_ASSERT(CmdFifoCount_A, cmd_count <= CmdCntWidth'(CmdFifoDepth))
  `JICE_ASSERT(IdleQuiet_A, idle_o |-> !data_valid_o && !ar_valid_o)

endmodule : jice_rdma
