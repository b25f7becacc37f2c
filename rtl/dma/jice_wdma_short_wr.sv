// Write DMA short-write formatter: turns a tag or completion write request (1..16 bytes at any
// address) into one or two INCR bursts with byte strobes.
//
// The bytes are shifted into the 32-byte window that starts at the 16-byte-aligned address at or
// below the request address; the window holds ShortBeats bus beats, of which the ones with a strobe
// set are written. A 4 KiB boundary can only fall in the middle of the window; when the written
// bytes straddle it, the request becomes two bursts, the second at the start of the next page (page
// number precomputed in the request stage). Pipeline: the request comes from a register (the job
// tracker's request register) -> window register (win_*) -> one beat per cycle into the beat FIFO,
// the burst's AW command into the command FIFO with its first beat. Latency: request accepted in
// cycle t -> AW command and first beat at the FIFO outputs in t+2. Handshakes: req, aw and beat are
// valid/ready; req_ready_o depends on the window register state and the output FIFOs only.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_wdma_types.svh"
module jice_wdma_short_wr
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg),
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t),
  localparam type jice_wdma_short_req_t = `JICE_WDMA_SHORT_REQ_T(jice_wdma_seq_t)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              test_en_i,  // opens the clock gates for scan
  // Tag and completion write requests
  input  logic              req_valid_i,
  output logic              req_ready_o,
  input  jice_wdma_short_req_t    req_i,
  // Bursts for the AW channel
  output logic              aw_valid_o,
  input  logic              aw_ready_i,
  output jice_wdma_aw_cmd_t aw_o,
  // W beats of the bursts
  output logic              beat_valid_o,
  input  logic              beat_ready_i,
  output jice_axi_w_t       beat_o,
  // Nothing buffered
  output logic              idle_o
);

  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned DataBytes = jice_data_bytes(Cfg);
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  // Bus beats of the 32-byte tag and completion window
  localparam int unsigned ShortBeats = jice_wdma_short_beats(Cfg);
  localparam int unsigned ShortIdxWidth = $clog2(ShortBeats);
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned FifoCntWidth = $clog2(FifoDepth + 1);
  localparam int unsigned WinBytes = 2 * BlockBytes;
  localparam int unsigned HalfBeats = ShortBeats / 2;  // beats below the middle of the window
  localparam int unsigned BlkOffWidth = $clog2(BlockBytes);

  `JICE_STATIC_ASSERT(ShortBeatsLegal_A, (ShortBeats == 2) || (ShortBeats == 4),
                      "Cfg.DataWidth must be 64 or 128")

  // Address of the beat holding addr (low BeatOffWidth bits cleared)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrWidth-1:0] jice_dma_beat_addr(logic [AddrWidth-1:0] addr);
    return {addr[AddrWidth-1:BeatOffWidth], {BeatOffWidth{1'b0}}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef logic [ShortIdxWidth-1:0] beat_idx_t;

  // Window of the request
  logic                    win_load;
  logic [BlkOffWidth-1:0]  w_off;
  logic [8*WinBytes-1:0]   w_data;
  logic [BlockBytes-1:0]   w_bytes;
  logic [WinBytes-1:0]     w_strb;
  logic [ShortBeats-1:0]   w_used;
  beat_idx_t               w_first;
  beat_idx_t               w_last;
  logic                    w_cross;
  logic [AddrWidth-1:0]    w_addr;     // address of the first written beat
  logic [PageNumWidth-1:0] w_page_p1;  // page after the request's page

  // Window register: window and beat loop
  logic                    win_valid_d;
  logic                    win_valid_q;
  logic [8*WinBytes-1:0]   win_data_q;
  logic [WinBytes-1:0]     win_strb_q;
  beat_idx_t               win_first_q;
  beat_idx_t               win_last_q;
  logic                    win_cross_q;
  logic [AddrWidth-1:0]    win_addr_q;     // address of the first written beat
  logic [PageNumWidth-1:0] win_page_p1_q;  // page after the request's page
  jice_wdma_kind_e         win_kind_q;
  jice_wdma_seq_t          win_seq_q;
  beat_idx_t               win_beat_d;
  beat_idx_t               win_beat_q;
  logic                    win_free;

  // Current beat
  logic                    burst_first;
  logic                    second_burst;
  logic                    end_of_req;
  logic                    emit;
  jice_axi_w_t             beat;
  jice_wdma_aw_cmd_t       aw_cmd;
  logic                    af_ready;
  logic                    bf_ready;
  logic [FifoCntWidth-1:0] af_count;
  logic [FifoCntWidth-1:0] bf_count;

  // -------------------------------------------------------------------------------------------
  // Window of the request
  // -------------------------------------------------------------------------------------------
  assign req_ready_o = win_free;
  assign win_load     = req_valid_i && win_free;

  always_comb begin
    w_off = req_i.addr[BlkOffWidth-1:0];
    for (int unsigned i = 0; i < BlockBytes; i++) begin
      w_bytes[i] = (BlkCntWidth'(i) < req_i.nbytes);
    end
    w_data = {128'h0, req_i.data} << (8 * w_off);
    w_strb = {{BlockBytes{1'b0}}, w_bytes} << w_off;
    for (int unsigned i = 0; i < ShortBeats; i++) begin
      w_used[i] = |w_strb[i*DataBytes+:DataBytes];
    end
    // First and last written beats (the written bytes are contiguous)
    w_first = '0;
    w_last  = '0;
    for (int i = ShortBeats - 1; i >= 0; i--) begin
      if (w_used[i]) begin
        w_first = beat_idx_t'(i);
      end
    end
    for (int i = 0; i < ShortBeats; i++) begin
      if (w_used[i]) begin
        w_last = beat_idx_t'(i);
      end
    end
    // The upper half of the window starts a new page
    w_cross = (req_i.addr[PageOffWidth-1:BlkOffWidth] == '1) && (|w_strb[WinBytes-1:BlockBytes]);
  end

  // The page increment of the second burst's address sits alone in front of its register
  assign w_addr    = jice_dma_beat_addr(req_i.addr);
  assign w_page_p1 = req_i.addr[AddrWidth-1:PageOffWidth] + PageNumWidth'(1);

  // -------------------------------------------------------------------------------------------
  // Window register: one beat per cycle
  // -------------------------------------------------------------------------------------------
  always_comb begin
    second_burst = win_cross_q && (win_beat_q == beat_idx_t'(HalfBeats));
    burst_first  = (win_beat_q == win_first_q) || second_burst;
    end_of_req   = (win_beat_q == win_last_q);

    beat.data = win_data_q[DataWidth*win_beat_q+:DataWidth];
    beat.strb = win_strb_q[DataBytes*win_beat_q+:DataBytes];
    beat.last = end_of_req || (win_cross_q && (win_beat_q == beat_idx_t'(HalfBeats - 1)));

    aw_cmd.kind = win_kind_q;
    aw_cmd.seq  = win_seq_q;
    if (second_burst) begin
      aw_cmd.addr = {win_page_p1_q, {PageOffWidth{1'b0}}};
      aw_cmd.len  = 4'(win_last_q - beat_idx_t'(HalfBeats));
      aw_cmd.last = 1'b1;
    end else begin
      aw_cmd.addr = win_addr_q;
      aw_cmd.len  = win_cross_q ? 4'(beat_idx_t'(HalfBeats - 1) - win_first_q) :
                                 4'(win_last_q - win_first_q);
      aw_cmd.last = !win_cross_q;
    end
  end

  assign emit    = win_valid_q && bf_ready && (!burst_first || af_ready);
  assign win_free = !win_valid_q || (emit && end_of_req);

  always_comb begin
    win_valid_d = win_valid_q;
    win_beat_d  = win_beat_q;
    if (win_load) begin
      win_valid_d = 1'b1;
      win_beat_d  = w_first;
    end else if (emit) begin
      win_valid_d = !end_of_req;
      win_beat_d  = win_beat_q + beat_idx_t'(1);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_beat_q  <= '0;
    end else begin
      win_valid_q <= win_valid_d;
      win_beat_q  <= win_beat_d;
    end
  end

  // Window register (data, strobes, address), clocked only when a request loads
  logic win_clk;

  jice_clk_gate u_win_cg (
    .clk_i    (clk_i),
    .en_i     (win_load),
    .test_en_i(test_en_i),
    .clk_o    (win_clk)
  );

  always_ff @(posedge win_clk) begin
    win_data_q    <= w_data;
    win_strb_q    <= w_strb;
    win_first_q   <= w_first;
    win_last_q    <= w_last;
    win_cross_q   <= w_cross;
    win_addr_q    <= w_addr;
    win_page_p1_q <= w_page_p1;
    win_kind_q    <= req_i.kind;
    win_seq_q     <= req_i.seq;
  end

  // -------------------------------------------------------------------------------------------
  // Output FIFOs
  // -------------------------------------------------------------------------------------------
  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (jice_wdma_aw_cmd_t),
    .Depth    (FifoDepth),
    .ClockGate(1'b0)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (emit && burst_first),
    .in_ready_o (af_ready),
    .in_data_i  (aw_cmd),
    .out_valid_o(aw_valid_o),
    .out_ready_i(aw_ready_i),
    .out_data_o (aw_o),
    .count_o    (af_count)
  );

  jice_fifo #(
    .T    (jice_axi_w_t),
    .Depth(FifoDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (emit),
    .in_ready_o (bf_ready),
    .in_data_i  (beat),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (beat_o),
    .count_o    (bf_count)
  );

  assign idle_o = !win_valid_q && (af_count == '0) && (bf_count == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(ReqStable_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `JICE_ASSERT(ReqBytes_A,
               req_valid_i |-> (req_i.nbytes != '0) && (req_i.nbytes <= BlkCntWidth'(BlockBytes)))
  `JICE_ASSERT(ReqKind_A, req_valid_i |-> (req_i.kind == WR_TAG) || (req_i.kind == WR_CPL))
  // The first written byte lies in the lower half of the window
  `JICE_ASSERT(FirstInLowerHalf_A, req_valid_i |-> (w_first < beat_idx_t'(HalfBeats)))
  `JICE_ASSERT(CrossNeedsUpper_A,
               win_valid_q && win_cross_q |-> (win_last_q >= beat_idx_t'(HalfBeats)))
  `JICE_ASSERT(BeatInRange_A,
               win_valid_q |-> (win_beat_q >= win_first_q) && (win_beat_q <= win_last_q))
  `JICE_ASSERT(BeatWritten_A, emit |-> (beat.strb != '0))
  `JICE_ASSERT(NoPageCross_A, emit && burst_first |-> !jice_dma_crosses_page(
                              Cfg, aw_cmd.addr, AxiLenWidth'(aw_cmd.len)))

endmodule : jice_wdma_short_wr
