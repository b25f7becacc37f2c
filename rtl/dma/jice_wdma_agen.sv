// Write DMA address generator: splits the output segments of each job into INCR bursts of at
// most 16 beats that never cross a BurstBytes-aligned boundary (hence never a 4 KiB page), and
// pushes each burst twice: as an AW command and as a data-path command (byte lanes of the first
// and last beat).
//
// Pipeline: segment FIFO -> P (length minus one) -> G (one burst per cycle: in-burst offsets,
// beats, lanes; the burst index counts inside the page and the page number steps to a value
// precomputed one cycle earlier) -> two command FIFOs. Address math is split into the bits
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

  // P stage: one segment, length minus one
  logic                 p_valid_d;
  logic                 p_valid_q;
  logic [AddrWidth-1:0] p_addr_q;
  logic [LenWidth-1:0]  p_len_m1_d;
  logic [LenWidth-1:0]  p_len_m1_q;
  jice_wdma_seq_t       p_seq_q;
  logic                 p_seg_last_d;  // the segment is the job's last
  logic                 p_seg_last_q;
  logic                 p_move;

  // G stage: burst loop of one segment
  logic                     g_valid_d;
  logic                     g_valid_q;
  logic [PageNumWidth-1:0]  g_page_d;
  logic [PageNumWidth-1:0]  g_page_q;
  logic [PageNumWidth-1:0]  g_page_p1_d;
  logic [PageNumWidth-1:0]  g_page_p1_q;
  logic [BurstIdxWidth-1:0] g_blk_d;
  logic [BurstIdxWidth-1:0] g_blk_q;
  logic [BurstOffWidth-1:0] g_lo_off_q;    // segment start inside its first burst
  logic [BurstOffWidth-1:0] g_hi_off_q;    // segment end (last byte) inside its last burst
  logic [SegBurstWidth-1:0] g_left_d;      // bursts after the current one
  logic [SegBurstWidth-1:0] g_left_q;
  logic                     g_first_d;
  logic                     g_first_q;
  jice_wdma_seq_t           g_seq_q;
  logic                     g_seg_last_q;
  logic                     g_load;
  logic                     g_step;
  logic                     g_is_last;
  logic                     g_free;
  logic [LenWidth:0]        g_end_sum;

  // Current burst
  logic [BurstOffWidth-1:0] b_lo_off;
  logic [BurstOffWidth-1:0] b_hi_off;
  logic [3:0]               b_len;
  jice_wdma_aw_cmd_t        b_aw;
  jice_wdma_w_cmd_t         b_w;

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
  assign p_move      = p_valid_q && g_free;
  assign seg_take    = hdr_valid_q && sfifo_valid && (!p_valid_q || p_move);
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

  // P stage: the segment's length minus one (a 16-bit decrement alone in its cycle)
  assign p_len_m1_d   = sfifo_seg.len - LenWidth'(1);
  assign p_seg_last_d = (hdr_left_q == 4'd1);

  always_comb begin
    p_valid_d = p_valid_q;
    if (seg_take) begin
      p_valid_d = 1'b1;
    end else if (p_move) begin
      p_valid_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Burst loop
  // -------------------------------------------------------------------------------------------
  assign g_is_last = (g_left_q == '0);
  assign g_step    = g_valid_q && awf_ready && wf_ready;
  assign g_free    = !g_valid_q || (g_step && g_is_last);
  assign g_load    = p_move;
  // Offset of the segment's last byte counted from the start of its first burst
  assign g_end_sum = (LenWidth + 1)'(p_addr_q[BurstOffWidth-1:0]) + (LenWidth + 1)'(p_len_m1_q);

  always_comb begin
    g_valid_d   = g_valid_q;
    g_page_d    = g_page_q;
    g_page_p1_d = g_page_p1_q;
    g_blk_d     = g_blk_q;
    g_left_d    = g_left_q;
    g_first_d   = g_first_q;
    if (g_load) begin
      g_valid_d   = 1'b1;
      g_page_d    = p_addr_q[AddrWidth-1:PageOffWidth];
      g_page_p1_d = p_addr_q[AddrWidth-1:PageOffWidth] + PageNumWidth'(1);
      g_blk_d     = p_addr_q[PageOffWidth-1:BurstOffWidth];
      g_left_d    = g_end_sum[LenWidth:BurstOffWidth];
      g_first_d   = 1'b1;
    end else if (g_step) begin
      if (g_is_last) begin
        g_valid_d = 1'b0;
      end else begin
        g_blk_d   = g_blk_q + BurstIdxWidth'(1);
        g_left_d  = g_left_q - SegBurstWidth'(1);
        g_first_d = 1'b0;
        // The next burst starts a new page: take the precomputed page number and precompute
        // the one after it (at least 4096 / BurstBytes cycles pass before it is needed)
        if (g_blk_q == '1) begin
          g_page_d    = g_page_p1_q;
          g_page_p1_d = g_page_p1_q + PageNumWidth'(1);
        end
      end
    end
  end

  // Lanes and beats of the current burst
  always_comb begin
    b_lo_off = g_first_q ? g_lo_off_q : '0;
    b_hi_off = g_is_last ? g_hi_off_q : '1;
    b_len    = b_hi_off[BurstOffWidth-1:BeatOffWidth] - b_lo_off[BurstOffWidth-1:BeatOffWidth];

    b_aw.addr = {g_page_q, g_blk_q, b_lo_off[BurstOffWidth-1:BeatOffWidth],
                 {BeatOffWidth{1'b0}}};
    b_aw.len  = b_len;
    b_aw.kind = WR_DATA;
    b_aw.seq  = g_seq_q;
    b_aw.last = g_is_last && g_seg_last_q;

    b_w.lo       = b_lo_off[BeatOffWidth-1:0];
    b_w.hi       = b_hi_off[BeatOffWidth-1:0];
    b_w.last_n   = {1'b0, b_hi_off[BeatOffWidth-1:0]} + (BeatOffWidth + 1)'(1);
    b_w.first_n  = (b_len == 4'd0) ?
                   ({1'b0, b_w.hi} - {1'b0, b_w.lo} + (BeatOffWidth + 1)'(1)) :
                   ((BeatOffWidth + 1)'(DataBytes) - {1'b0, b_w.lo});
    b_w.len      = b_len;
    b_w.job_last = g_is_last && g_seg_last_q;
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      p_valid_q   <= 1'b0;
      g_valid_q   <= 1'b0;
    end else begin
      hdr_valid_q <= hdr_valid_d;
      p_valid_q   <= p_valid_d;
      g_valid_q   <= g_valid_d;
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

  // P stage segment (address, length, slot: 71 bits at zonal-gateway), clocked only when a
  // segment is taken
  logic p_clk;

  jice_clk_gate u_p_cg (
    .clk_i    (clk_i),
    .en_i     (seg_take),
    .test_en_i(test_en_i),
    .clk_o    (p_clk)
  );

  always_ff @(posedge p_clk) begin
    p_addr_q     <= sfifo_seg.addr;
    p_len_m1_q   <= p_len_m1_d;
    p_seq_q      <= hdr_seq_q;
    p_seg_last_q <= p_seg_last_d;
  end

  // G stage burst position (two page numbers, burst index, bursts left: 86 bits at
  // zonal-gateway), clocked only when a segment loads or a burst leaves
  logic g_pos_en;
  logic g_pos_clk;

  assign g_pos_en = g_load || g_step;

  jice_clk_gate u_g_pos_cg (
    .clk_i    (clk_i),
    .en_i     (g_pos_en),
    .test_en_i(test_en_i),
    .clk_o    (g_pos_clk)
  );

  always_ff @(posedge g_pos_clk) begin
    g_page_q    <= g_page_d;
    g_page_p1_q <= g_page_p1_d;
    g_blk_q     <= g_blk_d;
    g_left_q    <= g_left_d;
    g_first_q   <= g_first_d;
  end

  always_ff @(posedge clk_i) begin
    if (g_load) begin
      g_lo_off_q   <= p_addr_q[BurstOffWidth-1:0];
      g_hi_off_q   <= g_end_sum[BurstOffWidth-1:0];
      g_seq_q      <= p_seq_q;
      g_seg_last_q <= p_seg_last_q;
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
    .in_valid_i (g_step),
    .in_ready_o (awf_ready),
    .in_data_i  (b_aw),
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
    .in_valid_i (g_step),
    .in_ready_o (wf_ready),
    .in_data_i  (b_w),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o),
    .count_o    (wf_count)
  );

  assign idle_o = !hdr_valid_q && !p_valid_q && !g_valid_q && (sfifo_count == '0) &&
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
  `JICE_ASSERT(BurstOrdered_A, g_valid_q |-> (b_hi_off >= b_lo_off))
  `JICE_ASSERT(BurstNoPageCross_A, g_step |-> !jice_dma_crosses_page(Cfg, b_aw.addr,
                                                                     AxiLenWidth'(b_aw.len)))
  `JICE_ASSERT(BurstFirstBytes_A,
               g_step |-> (b_w.first_n != '0) && (b_w.first_n <= (BeatOffWidth + 1)'(DataBytes)))
  `JICE_ASSERT(
    PageStepReady_A,
    g_step && !g_is_last && (g_blk_q == '1) |-> (g_page_p1_q == g_page_q + PageNumWidth'(1)))

endmodule : jice_wdma_agen
