// Write DMA address generator: splits the output segments of each job into INCR bursts of at
// most 16 beats that never cross a BurstBytes-aligned boundary (hence never a 4 KiB page), and
// pushes each burst twice: as an AW command and as a data-path command (byte lanes of the first
// and last beat).
//
// Pipeline: segment FIFO -> segment-length stage (seglen_*: length minus one) -> split stage
// (split_*: one burst per cycle: in-burst offsets, beats, lanes; the burst index counts inside
// the page and the page number steps to a value precomputed one cycle earlier; burst_*: the
// burst of this cycle) -> two command FIFOs. Address math is split into the bits
// below BurstBytes, the burst index inside the page and the page number, so no add is wider
// than 17 bits except the page increment, which sits alone in front of a register.
// Latency: segment accepted in cycle t -> first command at the FIFO outputs in t+4 (t+6 for a
// segment that queued behind others in the RAM of a segment FIFO over 16 entries).
// Handshakes: job, seg and both command outputs are valid/ready. A job with zero segments is
// accepted and dropped.
`include "jice_assert.svh"
`include "jice_wdma_types.svh"
module jice_wdma_agen
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t),
  localparam type jice_wdma_w_cmd_t = `JICE_WDMA_W_CMD_T(Cfg)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              test_en_i,  // opens the clock gates for scan
  // Jobs in job order: job slot and number of output segments
  input  logic              job_valid_i,
  output logic              job_ready_o,
  input  jice_wdma_seq_t    job_seq_i,
  input  logic [SegCountWidth-1:0] job_segs_i,
  // Output segments, job after job
  input  logic              seg_valid_i,
  output logic              seg_ready_o,
  input  jice_seg_t         seg_i,
  // Data bursts for the AW channel
  output logic              aw_valid_o,
  input  logic              aw_ready_i,
  output jice_wdma_aw_cmd_t aw_o,
  // Data bursts for the data path
  output logic              w_valid_o,
  input  logic              w_ready_i,
  output jice_wdma_w_cmd_t  w_o,
  // Nothing buffered
  output logic              idle_o
);

  localparam int unsigned DataBytes = jice_data_bytes(Cfg);
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  // Output segments buffered ahead of the address generator
  localparam int unsigned SegFifoDepth = jice_wdma_seg_fifo_depth(Cfg);
  // Data bursts of 16 beats, aligned to their own size: offset inside a burst, burst index
  // inside a page, and bursts of one segment minus one ((BurstBytes - 1 + 65535) / BurstBytes - 1)
  localparam int unsigned BurstOffWidth = jice_wdma_burst_off_width(Cfg);
  localparam int unsigned BurstIdxWidth = PageOffWidth - BurstOffWidth;
  localparam int unsigned SegBurstWidth = LenWidth + 1 - BurstOffWidth;
  localparam int unsigned CmdFifoDepth = 4;
  // Fill level of the segment FIFO; the RAM-backed build holds up to three more entries in its
  // output stage
  localparam int unsigned SegCntWidth = $clog2(SegFifoDepth + 4);
  // Deeper FIFOs keep their entries in RAM (jice_ram_fifo), shallower ones in gated flops
  localparam int unsigned FlopFifoMaxDepth = 16;
  localparam int unsigned CmdCntWidth = $clog2(CmdFifoDepth + 1);
  localparam int unsigned BeatIdxWidth = BurstOffWidth - BeatOffWidth;  // beat index in a burst

  `JICE_STATIC_ASSERT(BurstFitsPage_A, BurstOffWidth <= PageOffWidth,
                      "a burst must not be larger than a page")
  `JICE_STATIC_ASSERT(BeatIdxWidth_A, BeatIdxWidth == 4, "a burst has 16 beats")
  `JICE_STATIC_ASSERT(AddrWidthLegal_A, AddrWidth > PageOffWidth, "AddrWidth must exceed 12")

  // Segment FIFO
  logic                   sfifo_valid;
  logic                   sfifo_ready;
  jice_seg_t              sfifo_seg;
  logic [SegCntWidth-1:0] sfifo_count;

  // Job header: slot and segments still to take
  logic           hdr_valid_d;
  logic           hdr_valid_q;
  jice_wdma_seq_t hdr_seq_d;
  jice_wdma_seq_t hdr_seq_q;
  logic [3:0]     hdr_left_d;
  logic [3:0]     hdr_left_q;
  logic           seg_take;
  logic           hdr_done;

  // Segment-length stage: one segment, length minus one
  logic                 seglen_valid_d;
  logic                 seglen_valid_q;
  logic [AddrWidth-1:0] seglen_addr_q;
  logic [LenWidth-1:0]  seglen_len_m1_d;
  logic [LenWidth-1:0]  seglen_len_m1_q;
  jice_wdma_seq_t       seglen_seq_q;
  logic                 seglen_seg_last_d;  // the segment is the job's last
  logic                 seglen_seg_last_q;
  logic                 seglen_move;

  // Split stage: burst loop of one segment
  logic                     split_valid_d;
  logic                     split_valid_q;
  logic [PageNumWidth-1:0]  split_page_d;
  logic [PageNumWidth-1:0]  split_page_q;
  logic [PageNumWidth-1:0]  split_page_p1_d;
  logic [PageNumWidth-1:0]  split_page_p1_q;
  logic [BurstIdxWidth-1:0] split_blk_d;
  logic [BurstIdxWidth-1:0] split_blk_q;
  logic [BurstOffWidth-1:0] split_lo_off_q;    // segment start inside its first burst
  logic [BurstOffWidth-1:0] split_hi_off_q;    // segment end (last byte) inside its last burst
  logic [SegBurstWidth-1:0] split_left_d;      // bursts after the current one
  logic [SegBurstWidth-1:0] split_left_q;
  logic                     split_first_d;
  logic                     split_first_q;
  jice_wdma_seq_t           split_seq_q;
  logic                     split_seg_last_q;
  logic                     split_load;
  logic                     split_step;
  logic                     split_is_last;
  logic                     split_free;
  logic [LenWidth:0]        split_end_sum;

  // Current burst
  logic [BurstOffWidth-1:0] burst_lo_off;
  logic [BurstOffWidth-1:0] burst_hi_off;
  logic [3:0]               burst_len;
  jice_wdma_aw_cmd_t        burst_aw;
  jice_wdma_w_cmd_t         burst_w;

  // Command FIFOs
  logic                   awf_ready;
  logic                   wf_ready;
  logic [CmdCntWidth-1:0] awf_count;
  logic [CmdCntWidth-1:0] wf_count;

  // Segment FIFO: MaxJobs entries. Over 16 entries the storage is a RAM behind a three-entry
  // output stage (an entry through the RAM reaches the output two cycles later than through
  // flops; the FIFO fills only while the burst loop is busy, so no cycle is lost)
  if (SegFifoDepth > FlopFifoMaxDepth) begin : g_seg_ram
    jice_ram_fifo #(
      .T           (jice_seg_t),
      .Depth       (SegFifoDepth),
      .FlopMaxDepth(FlopFifoMaxDepth)
    ) u_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(sfifo_valid),
      .out_ready_i(sfifo_ready),
      .out_data_o (sfifo_seg),
      .count_o    (sfifo_count)
    );
  end else begin : g_seg_flops
    logic [$clog2(SegFifoDepth + 1)-1:0] seg_count;

    jice_fifo #(
      .T    (jice_seg_t),
      .Depth(SegFifoDepth)
    ) u_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .flush_i    (1'b0),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(sfifo_valid),
      .out_ready_i(sfifo_ready),
      .out_data_o (sfifo_seg),
      .count_o    (seg_count)
    );

    assign sfifo_count = SegCntWidth'(seg_count);
  end

  // -------------------------------------------------------------------------------------------
  // Job header and segment intake
  // -------------------------------------------------------------------------------------------
  assign seglen_move      = seglen_valid_q && split_free;
  assign seg_take    = hdr_valid_q && sfifo_valid && (!seglen_valid_q || seglen_move);
  assign sfifo_ready = seg_take;
  assign hdr_done    = seg_take && (hdr_left_q == 4'd1);
  assign job_ready_o = !hdr_valid_q || hdr_done;

  always_comb begin
    hdr_valid_d = hdr_valid_q;
    hdr_seq_d   = hdr_seq_q;
    hdr_left_d  = hdr_left_q;
    if (job_valid_i && job_ready_o) begin
      hdr_valid_d = (job_segs_i != '0);
      hdr_seq_d   = job_seq_i;
      hdr_left_d  = job_segs_i;
    end else if (hdr_done) begin
      hdr_valid_d = 1'b0;
    end else if (seg_take) begin
      hdr_left_d = hdr_left_q - 4'd1;
    end
  end

  // Segment-length stage: the segment's length minus one (a 16-bit decrement alone in its cycle)
  assign seglen_len_m1_d   = sfifo_seg.len - LenWidth'(1);
  assign seglen_seg_last_d = (hdr_left_q == 4'd1);

  always_comb begin
    seglen_valid_d = seglen_valid_q;
    if (seg_take) begin
      seglen_valid_d = 1'b1;
    end else if (seglen_move) begin
      seglen_valid_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Burst loop
  // -------------------------------------------------------------------------------------------
  assign split_is_last = (split_left_q == '0);
  assign split_step    = split_valid_q && awf_ready && wf_ready;
  assign split_free    = !split_valid_q || (split_step && split_is_last);
  assign split_load    = seglen_move;
  // Offset of the segment's last byte counted from the start of its first burst
  assign split_end_sum = (LenWidth + 1)'(seglen_addr_q[BurstOffWidth-1:0]) +
                         (LenWidth + 1)'(seglen_len_m1_q);

  always_comb begin
    split_valid_d   = split_valid_q;
    split_page_d    = split_page_q;
    split_page_p1_d = split_page_p1_q;
    split_blk_d     = split_blk_q;
    split_left_d    = split_left_q;
    split_first_d   = split_first_q;
    if (split_load) begin
      split_valid_d   = 1'b1;
      split_page_d    = seglen_addr_q[AddrWidth-1:PageOffWidth];
      split_page_p1_d = seglen_addr_q[AddrWidth-1:PageOffWidth] + PageNumWidth'(1);
      split_blk_d     = seglen_addr_q[PageOffWidth-1:BurstOffWidth];
      split_left_d    = split_end_sum[LenWidth:BurstOffWidth];
      split_first_d   = 1'b1;
    end else if (split_step) begin
      if (split_is_last) begin
        split_valid_d = 1'b0;
      end else begin
        split_blk_d   = split_blk_q + BurstIdxWidth'(1);
        split_left_d  = split_left_q - SegBurstWidth'(1);
        split_first_d = 1'b0;
        // The next burst starts a new page: take the precomputed page number and precompute
        // the one after it (at least 4096 / BurstBytes cycles pass before it is needed)
        if (split_blk_q == '1) begin
          split_page_d    = split_page_p1_q;
          split_page_p1_d = split_page_p1_q + PageNumWidth'(1);
        end
      end
    end
  end

  // Lanes and beats of the current burst
  always_comb begin
    burst_lo_off = split_first_q ? split_lo_off_q : '0;
    burst_hi_off = split_is_last ? split_hi_off_q : '1;
    burst_len    = burst_hi_off[BurstOffWidth-1:BeatOffWidth] -
                   burst_lo_off[BurstOffWidth-1:BeatOffWidth];

    burst_aw.addr = {split_page_q, split_blk_q, burst_lo_off[BurstOffWidth-1:BeatOffWidth],
                 {BeatOffWidth{1'b0}}};
    burst_aw.len  = burst_len;
    burst_aw.kind = WR_DATA;
    burst_aw.seq  = split_seq_q;
    burst_aw.last = split_is_last && split_seg_last_q;

    burst_w.lo       = burst_lo_off[BeatOffWidth-1:0];
    burst_w.hi       = burst_hi_off[BeatOffWidth-1:0];
    burst_w.last_n   = {1'b0, burst_hi_off[BeatOffWidth-1:0]} + (BeatOffWidth + 1)'(1);
    burst_w.first_n  = (burst_len == 4'd0) ?
                   ({1'b0, burst_w.hi} - {1'b0, burst_w.lo} + (BeatOffWidth + 1)'(1)) :
                   ((BeatOffWidth + 1)'(DataBytes) - {1'b0, burst_w.lo});
    burst_w.len      = burst_len;
    burst_w.job_last = split_is_last && split_seg_last_q;
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      seglen_valid_q   <= 1'b0;
      split_valid_q   <= 1'b0;
    end else begin
      hdr_valid_q <= hdr_valid_d;
      seglen_valid_q   <= seglen_valid_d;
      split_valid_q   <= split_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      hdr_seq_q <= hdr_seq_d;
    end
    if ((job_valid_i && job_ready_o) || seg_take) begin
      hdr_left_q <= hdr_left_d;
    end
  end

  // Segment-length stage segment (address, length, slot: 71 bits at zonal-gateway), clocked only
  // when a segment is taken
  logic seglen_clk;

  jice_clk_gate u_seglen_cg (
    .clk_i    (clk_i),
    .en_i     (seg_take),
    .test_en_i(test_en_i),
    .clk_o    (seglen_clk)
  );

  always_ff @(posedge seglen_clk) begin
    seglen_addr_q     <= sfifo_seg.addr;
    seglen_len_m1_q   <= seglen_len_m1_d;
    seglen_seq_q      <= hdr_seq_q;
    seglen_seg_last_q <= seglen_seg_last_d;
  end

  // Split stage burst position (two page numbers, burst index, bursts left: 86 bits at
  // zonal-gateway), clocked only when a segment loads or a burst leaves
  logic split_pos_en;
  logic split_pos_clk;

  assign split_pos_en = split_load || split_step;

  jice_clk_gate u_split_pos_cg (
    .clk_i    (clk_i),
    .en_i     (split_pos_en),
    .test_en_i(test_en_i),
    .clk_o    (split_pos_clk)
  );

  always_ff @(posedge split_pos_clk) begin
    split_page_q    <= split_page_d;
    split_page_p1_q <= split_page_p1_d;
    split_blk_q     <= split_blk_d;
    split_left_q    <= split_left_d;
    split_first_q   <= split_first_d;
  end

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      split_lo_off_q   <= seglen_addr_q[BurstOffWidth-1:0];
      split_hi_off_q   <= split_end_sum[BurstOffWidth-1:0];
      split_seq_q      <= seglen_seq_q;
      split_seg_last_q <= seglen_seg_last_q;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Command FIFOs: a burst enters both in the same cycle
  // -------------------------------------------------------------------------------------------
  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (jice_wdma_aw_cmd_t),
    .Depth    (CmdFifoDepth),
    .ClockGate(1'b0)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (split_step),
    .in_ready_o (awf_ready),
    .in_data_i  (burst_aw),
    .out_valid_o(aw_valid_o),
    .out_ready_i(aw_ready_i),
    .out_data_o (aw_o),
    .count_o    (awf_count)
  );

  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (jice_wdma_w_cmd_t),
    .Depth    (CmdFifoDepth),
    .ClockGate(1'b0)
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (split_step),
    .in_ready_o (wf_ready),
    .in_data_i  (burst_w),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o),
    .count_o    (wf_count)
  );

  assign idle_o = !hdr_valid_q && !seglen_valid_q && !split_valid_q && (sfifo_count == '0) &&
                  (awf_count == '0) && (wf_count == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(JobSegsRange_A, job_valid_i |-> (job_segs_i <= 4'(MaxListEntries)))
  `JICE_ASSERT(SegLenNonZero_A, seg_valid_i |-> (seg_i.len != '0))
  `JICE_ASSERT(JobStable_A, job_valid_i && !job_ready_o |=> job_valid_i && $stable
                            ({job_seq_i, job_segs_i}))
  `JICE_ASSERT(SegStable_A, seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(seg_i))
  `JICE_ASSERT(HdrLeftNonZero_A, hdr_valid_q |-> (hdr_left_q != 4'd0))
  `JICE_ASSERT(BurstOrdered_A, split_valid_q |-> (burst_hi_off >= burst_lo_off))
  `JICE_ASSERT(BurstNoPageCross_A, split_step |-> !jice_dma_crosses_page(
                                   Cfg, burst_aw.addr, AxiLenWidth'(burst_aw.len)))
  `JICE_ASSERT(
    BurstFirstBytes_A,
    split_step |-> (burst_w.first_n != '0) && (burst_w.first_n <= (BeatOffWidth + 1)'(DataBytes)))
  logic page_next_ok;  // the precomputed next page number is ready
  assign page_next_ok = (split_page_p1_q == split_page_q + PageNumWidth'(1));
  `JICE_ASSERT(PageStepReady_A,
               split_step && !split_is_last && (split_blk_q == '1) |-> page_next_ok)

endmodule : jice_wdma_agen
