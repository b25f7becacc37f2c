// Write DMA bus side: commits bursts to AW (tag and completion bursts before data bursts), keeps
// the W channel in AW order, and pairs each B response with the record of its burst.
//
// Every write uses AWID 0, so B responses return in AW order and a FIFO of burst records pairs
// them. A burst is committed when it enters the AW spill register: its W-order entry and B record
// are pushed in that cycle, so W beats may leave before the AW handshake (never waiting for
// AWREADY) and always in AW order. A data burst is committed only when all of its beats are in
// the burst buffer (d_ready_i), and a tag or completion burst has all its bytes in the
// short-write formatter's window, so once an AW is committed its W beats wait for nothing but
// WREADY. A B response with no burst waiting for it (no AW accepted without its B, or a BID other
// than 0) is dropped and pulses stale_rsp_o.
// Latency: command at the input in cycle t -> AW valid in t+1; a B response is paired with its
// record in the cycle it arrives (bdone_o is combinational from b_i and the record FIFO output).
// Throughput: one AW per cycle, one W beat per cycle across bursts.
// Handshakes: commands, beats, AW and W are valid/ready; b_ready_o is constant 1 (a B response
// never waits: the job tracker takes every record in the cycle it appears).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_wdma_types.svh"
module jice_wdma_axi
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg),
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t),
  localparam type jice_wdma_brec_t = `JICE_WDMA_BREC_T(jice_wdma_seq_t)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              test_en_i,  // opens the clock gates for scan
  // Data bursts from the address generator
  input  logic              d_aw_valid_i,
  output logic              d_aw_ready_o,
  input  jice_wdma_aw_cmd_t d_aw_i,
  // A whole data burst is in the burst buffer; one is committed
  input  logic              d_ready_i,
  output logic              d_commit_o,
  // Tag and completion bursts from the short-write formatter
  input  logic              s_aw_valid_i,
  output logic              s_aw_ready_o,
  input  jice_wdma_aw_cmd_t s_aw_i,
  // AWPROT of each job slot (the Q_PROT of the slot's queue)
  input  logic [2:0]        slot_prot_i[jice_wdma_jobs(Cfg)],
  // Beats of the data path and of the short-write formatter
  input  logic              d_w_valid_i,
  output logic              d_w_ready_o,
  input  jice_axi_w_t       d_w_i,
  input  logic              s_w_valid_i,
  output logic              s_w_ready_o,
  input  jice_axi_w_t       s_w_i,
  // The last data burst of a job was committed
  output logic              d_job_done_o,
  // Record of the burst whose B response arrived, and its error
  output logic              bdone_valid_o,
  output jice_wdma_brec_t   bdone_o,
  output logic              bdone_err_o,
  // AXI4 write channels
  output logic              aw_valid_o,
  input  logic              aw_ready_i,
  output jice_axi_ax_t      aw_o,
  output logic              w_valid_o,
  input  logic              w_ready_i,
  output jice_axi_w_t       w_o,
  input  logic              b_valid_i,
  output logic              b_ready_o,
  input  jice_axi_b_t       b_i,
  // One pulse per dropped B response (no burst waiting for it), registered
  output logic              stale_rsp_o,
  // Nothing committed or outstanding
  output logic              idle_o
);

  localparam int unsigned DataBytes = jice_data_bytes(Cfg);
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  localparam logic [2:0] AxiSizeBeat = 3'(BeatOffWidth);
  // Bursts committed to AW whose B response has not been processed (all use AWID 0)
  localparam int unsigned MaxWriteBursts = jice_wdma_max_write_bursts(Cfg);
  localparam int unsigned WordDepth = 4;  // bursts committed ahead of their W beats
  localparam int unsigned WordCntWidth = $clog2(WordDepth + 1);
  // Burst records held; over 16 entries the record FIFO keeps them in RAM behind a three-entry
  // output stage, which can hold up to three records more
  localparam int unsigned BrecCntWidth = $clog2(MaxWriteBursts + 4);

  `JICE_STATIC_ASSERT(MaxWriteBurstsLegal_A, MaxWriteBursts >= 2,
                      "Cfg.MaxJobs must be at least 1 (MaxWriteBursts = 2 x MaxJobs)")

  // AW commit
  logic                     can_commit;
  logic                     take_s;
  logic                     take_d;
  jice_wdma_aw_cmd_t        sel;
  jice_axi_ax_t             ax;
  jice_wdma_word_t          word_in;
  jice_wdma_brec_t          brec_in;
  logic                     awsp_ready;

  // W order
  logic                    wo_valid;
  logic                    wo_pop;
  jice_wdma_word_t         wo;
  logic                    word_ready;
  logic [WordCntWidth-1:0] word_count;
  logic                    src_valid;
  jice_axi_w_t             src_beat;
  logic                    w_move;
  logic                    wsp_ready;

  // B
  logic                    b_take;     // a B response with a burst waiting for it
  logic                    b_stale;    // a B response without one: dropped
  logic                    stale_q;
  logic                    brec_ready;
  logic                    brec_valid;
  logic [BrecCntWidth-1:0] brec_count;
  logic [BrecCntWidth-1:0] out_cnt_d;  // AW accepted, B not yet received
  logic [BrecCntWidth-1:0] out_cnt_q;

  // -------------------------------------------------------------------------------------------
  // AW commit: tag and completion bursts first (at most three per job), then data bursts whose
  // beats are all buffered. Data bursts leave the buffer in command order, so the buffer's
  // oldest whole burst is the oldest data AW command.
  // -------------------------------------------------------------------------------------------
  assign can_commit   = awsp_ready && word_ready && brec_ready;
  assign take_s       = can_commit && s_aw_valid_i;
  assign take_d       = can_commit && !s_aw_valid_i && d_aw_valid_i && d_ready_i;
  assign s_aw_ready_o = can_commit;
  assign d_aw_ready_o = can_commit && !s_aw_valid_i && d_ready_i;
  assign d_commit_o   = take_d;
  assign d_job_done_o = take_d && d_aw_i.last;

  always_comb begin
    sel = take_s ? s_aw_i : d_aw_i;

    ax.id    = '0;
    ax.addr  = sel.addr;
    ax.len   = 8'(sel.len);
    ax.size  = AxiSizeBeat;
    ax.burst = AxiBurstIncr;
    ax.prot  = slot_prot_i[sel.seq];

    word_in.short_src = take_s;
    word_in.len       = sel.len;

    brec_in.kind = sel.kind;
    brec_in.seq  = sel.seq;
    brec_in.last = sel.last;
  end

  jice_spill_reg #(
    .T(jice_axi_ax_t)
  ) u_aw_spill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (take_s || take_d),
    .in_ready_o (awsp_ready),
    .in_data_i  (ax),
    .out_valid_o(aw_valid_o),
    .out_ready_i(aw_ready_i),
    .out_data_o (aw_o)
  );

  // -------------------------------------------------------------------------------------------
  // W channel in AW order
  // -------------------------------------------------------------------------------------------
  // Entries of 5 bits: enable multiplexers cost less than a clock gate
  jice_fifo #(
    .T        (jice_wdma_word_t),
    .Depth    (WordDepth),
    .ClockGate(1'b0)
  ) u_word_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (take_s || take_d),
    .in_ready_o (word_ready),
    .in_data_i  (word_in),
    .out_valid_o(wo_valid),
    .out_ready_i(wo_pop),
    .out_data_o (wo),
    .count_o    (word_count)
  );

  assign src_valid   = wo.short_src ? s_w_valid_i : d_w_valid_i;
  assign src_beat    = wo.short_src ? s_w_i : d_w_i;
  assign w_move      = wo_valid && src_valid && wsp_ready;
  assign d_w_ready_o = wo_valid && !wo.short_src && wsp_ready;
  assign s_w_ready_o = wo_valid && wo.short_src && wsp_ready;
  assign wo_pop      = w_move && src_beat.last;

  jice_spill_reg #(
    .T(jice_axi_w_t)
  ) u_w_spill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (wo_valid && src_valid),
    .in_ready_o (wsp_ready),
    .in_data_i  (src_beat),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o)
  );

  // -------------------------------------------------------------------------------------------
  // B responses: in AW order (one ID), paired with the burst records
  // -------------------------------------------------------------------------------------------
  assign b_ready_o = 1'b1;
  // Only AWID 0 is used, and a B can answer only an AW that was accepted
  assign b_take    = b_valid_i && (b_i.id == '0) && (out_cnt_q != '0);
  assign b_stale   = b_valid_i && !b_take;
  assign stale_rsp_o = stale_q;

  // The record of a burst is pushed when the burst enters the AW spill register, a cycle or more
  // before its AW handshake, and records leave one per B response: the output stage refills one
  // record per cycle, so the record of a B is always at the output (BHasRecord_A)
  jice_ram_fifo #(
    .T    (jice_wdma_brec_t),
    .Depth(MaxWriteBursts)
  ) u_brec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (take_s || take_d),
    .in_ready_o (brec_ready),
    .in_data_i  (brec_in),
    .out_valid_o(brec_valid),
    .out_ready_i(b_take),
    .out_data_o (bdone_o),
    .count_o    (brec_count)
  );

  // The record FIFO output is a register, so a B response is paired and passed on in the cycle
  // it arrives
  assign bdone_valid_o = b_take;
  assign bdone_err_o   = b_i.resp[1];  // SLVERR or DECERR

  always_comb begin
    out_cnt_d = out_cnt_q;
    if ((aw_valid_o && aw_ready_i) && !b_take) begin
      out_cnt_d = out_cnt_q + BrecCntWidth'(1);
    end else if (b_take && !(aw_valid_o && aw_ready_i)) begin
      out_cnt_d = out_cnt_q - BrecCntWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cnt_q <= '0;
      stale_q   <= 1'b0;
    end else begin
      out_cnt_q <= out_cnt_d;
      stale_q   <= b_stale;
    end
  end

  assign idle_o = !aw_valid_o && !w_valid_o && (word_count == '0) &&
                  (brec_count == '0) && (out_cnt_q == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions: AXI4 write rules and the counters
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(AwStable_A, aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o))
  `JICE_ASSERT(WStable_A, w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o))
  `JICE_ASSERT(AwLen_A, aw_valid_o |-> (aw_o.len <= 8'(AxiMaxBurstBeats - 1)))
  `JICE_ASSERT(AwSize_A, aw_valid_o |-> (aw_o.size == AxiSizeBeat))
  `JICE_ASSERT(AwBurst_A, aw_valid_o |-> (aw_o.burst == AxiBurstIncr))
  `JICE_ASSERT(AwId_A, aw_valid_o |-> (aw_o.id == '0))
  `JICE_ASSERT(AwBeatAligned_A, aw_valid_o |-> (aw_o.addr[BeatOffWidth-1:0] == '0))
  `JICE_ASSERT(AwNoPageCross_A, aw_valid_o |-> !jice_dma_crosses_page(Cfg, aw_o.addr, aw_o.len))
  `JICE_ASSERT(WStrbNonZero_A, w_valid_o |-> (w_o.strb != '0))
  // A B response answers an accepted AW of ID 0. One without a burst waiting for it is dropped
  // (b_stale) and counted; it breaks the rule of the integration specification, section
  // "Clocks and resets" (no response of a burst issued before a reset of the engine after it)
  `JICE_ASSERT(BStale_A, !b_stale)
  `JICE_ASSERT(BHasRecord_A, b_take |-> brec_valid)
  `JICE_ASSERT(OutstandingBound_A, out_cnt_q <= brec_count)
  `JICE_ASSERT(SAwKind_A, s_aw_valid_i |-> (s_aw_i.kind != WR_DATA))
  `JICE_ASSERT(DAwKind_A, d_aw_valid_i |-> (d_aw_i.kind == WR_DATA))
  `JICE_ASSERT(DAwStable_A, d_aw_valid_i && !d_aw_ready_o |=> d_aw_valid_i && $stable(d_aw_i))
  `JICE_ASSERT(SAwStable_A, s_aw_valid_i && !s_aw_ready_o |=> s_aw_valid_i && $stable(s_aw_i))
  `JICE_ASSERT(IdleQuiet_A, idle_o |-> !aw_valid_o && !w_valid_o)

`ifndef JICE_NO_ASSERT
  // W beats per burst equal AWLEN + 1 with WLAST on the last one, and the strobes of a burst
  // cover one contiguous byte range: every beat between the first and the last is full, the
  // first beat reaches the top lane and the last beat starts at lane 0
  logic [3:0]         wbeat_d;
  logic [3:0]         wbeat_q;
  logic               w_first;
  logic               w_final;
  logic [DataBytes:0] strb_edges;  // lane boundaries where the strobe changes, zero padded

  assign wbeat_d = src_beat.last ? 4'd0 : wbeat_q + 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= 4'd0;
    end else if (w_move) begin
      wbeat_q <= wbeat_d;
    end
  end

  assign w_first = (wbeat_q == 4'd0);
  assign w_final = (wbeat_q == wo.len);
  assign strb_edges = {1'b0, src_beat.strb} ^ {src_beat.strb, 1'b0};

  `JICE_ASSERT(WLastOnLastBeat_A, w_move |-> (src_beat.last == w_final))
  `JICE_ASSERT(WBeatsWithinLen_A, wo_valid |-> (wbeat_q <= wo.len))
  `JICE_ASSERT(WStrbInner_A, w_move && !w_first && !w_final |-> (src_beat.strb == '1))
  `JICE_ASSERT(WStrbFirst_A, w_move && w_first && !w_final |-> src_beat.strb[DataBytes-1])
  `JICE_ASSERT(WStrbLast_A, w_move && w_final && !w_first |-> src_beat.strb[0])
  `JICE_ASSERT(WStrbContig_A, w_move |-> ($countones(strb_edges) == 2))

  // An accepted AW never waits for its data: while the bus holds an accepted AW whose last W
  // beat has not been transferred, a W beat is offered (all beats of a committed burst are
  // buffered). W may lead AW, so the difference of the two counts can be negative.
  logic signed [7:0] aw_ahead_d;  // AW handshakes minus W handshakes with WLAST
  logic signed [7:0] aw_ahead_q;

  always_comb begin
    aw_ahead_d = aw_ahead_q + 8'(aw_valid_o && aw_ready_i) - 8'(w_valid_o && w_ready_i && w_o.last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_d;
    end
  end

  `JICE_ASSERT(AwNeverWaitsForData_A, (aw_ahead_q > 0) |-> w_valid_o)
`endif

endmodule : jice_wdma_axi
