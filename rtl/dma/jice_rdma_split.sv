// Read DMA address generator: splits each read segment into AXI4 INCR bursts of full beats, at
// most AxiMaxBurstBeats long and never crossing a 4 KiB boundary.
//
// A segment (any start byte, 1..65535 bytes) is loaded into the segment registers when the
// previous segment emits its last burst, so back-to-back segments of one burst each still give
// one burst per cycle. Each burst carries the byte range it delivers: lo (first valid byte of its
// first beat, non-zero only on the first burst of a segment) and hi (last valid byte of its last
// beat, below DataBytes-1 only on the last burst of a segment).
//
// Latency: a request accepted in cycle t gives its first burst on cmd_o in cycle t+1.
// Handshakes: req (valid/ready, ready from registers and cmd_ready_i); cmd (valid/ready, valid
// and payload from registers and the burst-length compare).
// The next address is an in-page add of the beat index; on its carry the page number takes the
// precomputed page + 1 (page_inc_q), so no add over the page number sits behind the burst-length
// compare. page_inc_q is recomputed every cycle from the page register; it is stale only in the
// cycle after a page change, and a burst then cannot reach the next page (a burst is at most 16
// beats, a page at least 256). The beats left are a SegBeatWidth-bit subtract.
`include "jice_assert.svh"
`include "jice_rdma_types.svh"
module jice_rdma_split
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rdma_burst_t = `JICE_RDMA_BURST_T(Cfg),
  localparam type jice_rdma_cmd_t = `JICE_RDMA_CMD_T(jice_rdma_burst_t)
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           test_en_i,  // opens the clock gates for scan
  // Read segments, in stream order
  input  logic           req_valid_i,
  output logic           req_ready_o,
  input  jice_rd_req_t   req_i,
  input  logic [PageNumWidth-1:0] req_page_inc_i,  // page number of req_i.addr plus one
  input  logic [2:0]     req_prot_i,       // ARPROT of req_i (Q_PROT of its queue)
  // Burst commands to AR issue
  output logic           cmd_valid_o,
  input  logic           cmd_ready_i,
  output jice_rdma_cmd_t cmd_o,
  // No segment in progress
  output logic           idle_o
);

  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  localparam int unsigned PageBeatWidth = jice_dma_page_beat_width(Cfg);
  localparam int unsigned SegBeatWidth = jice_dma_seg_beat_width(Cfg);

  `JICE_STATIC_ASSERT(DataWidthLegal_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  // The address helpers take whole addresses and read only the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Byte offset of addr inside its beat
  function automatic logic [BeatOffWidth-1:0] jice_dma_beat_off(logic [AddrWidth-1:0] addr);
    return addr[BeatOffWidth-1:0];
  endfunction

  // Beats from the beat holding addr to the end of its page, minus one (the complement of the
  // beat index inside the page)
  function automatic logic [PageBeatWidth-1:0] jice_dma_page_beats_m1(logic [AddrWidth-1:0] addr);
    return ~addr[PageOffWidth-1:BeatOffWidth];
  endfunction

  // Length field (beats minus one) of the next burst at beat address addr with rem_m1 + 1 beats
  // still to read: the least of the maximum burst, the beats to the page end and the beats left
  function automatic logic [3:0] jice_dma_burst_len_m1(logic [AddrWidth-1:0] addr,
                                                       logic [SegBeatWidth-1:0] rem_m1);
    logic [PageBeatWidth-1:0] page_m1;
    logic [3:0]               cap_m1;
    page_m1 = jice_dma_page_beats_m1(addr);
    cap_m1  = (page_m1 < PageBeatWidth'(MaxBurstLenM1)) ? page_m1[3:0] : MaxBurstLenM1;
    return (rem_m1 < SegBeatWidth'(cap_m1)) ? rem_m1[3:0] : cap_m1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Segment registers: the remaining part of the segment being split
  logic                    seg_valid_d;
  logic                    seg_valid_q;
  logic [PageNumWidth-1:0] page_d;                   // page of the next burst
  logic [PageNumWidth-1:0] page_q;
  logic [PageNumWidth-1:0] page_inc_d;               // page_q + 1, see header
  logic [PageNumWidth-1:0] page_inc_q;
  logic [PageBeatWidth-1:0] beat_d;                 // beat index in the page of the next burst
  logic [PageBeatWidth-1:0] beat_q;
  logic [SegBeatWidth-1:0] rem_m1_d;                 // beats left minus one
  logic [SegBeatWidth-1:0] rem_m1_q;
  logic                    first_d;                  // next burst is the first of the segment
  logic                    first_q;
  logic [BeatOffWidth-1:0] lo_d;
  logic [BeatOffWidth-1:0] lo_q;
  logic [BeatOffWidth-1:0] hi_d;
  logic [BeatOffWidth-1:0] hi_q;
  logic                    last_d;                   // the segment ends its stream
  logic                    last_q;
  jice_rd_client_e         client_d;
  jice_rd_client_e         client_q;
  logic [UserWidth-1:0]    user_d;
  logic [UserWidth-1:0]    user_q;
  logic [2:0]              prot_d;
  logic [2:0]              prot_q;

  logic                    emit;      // a burst moves to the command FIFO
  logic                    load;      // a new segment enters the segment registers
  logic [3:0]              blen_m1;   // length field of the burst on cmd_o
  logic                    seg_done;  // the burst on cmd_o is the last of the segment
  logic [LenWidth:0]       end_off;   // offset of the segment's last byte from its first beat
  logic [AddrWidth-1:0]    addr;      // beat address of the burst on cmd_o
  logic [PageBeatWidth:0]  beat_sum;  // beat index after the burst, with the page carry
  logic [PageNumWidth-1:0] req_page;

  // -------------------------------------------------------------------------------------------
  // Burst of the current segment
  // -------------------------------------------------------------------------------------------
  assign addr     = {page_q, beat_q, {BeatOffWidth{1'b0}}};
  assign blen_m1  = jice_dma_burst_len_m1(addr, rem_m1_q);
  assign seg_done = (rem_m1_q == SegBeatWidth'(blen_m1));

  always_comb begin
    cmd_o                   = '0;
    cmd_o.addr              = addr;
    cmd_o.burst.len_m1      = blen_m1;
    cmd_o.burst.lo          = first_q ? lo_q : '0;
    cmd_o.burst.hi          = seg_done ? hi_q : '1;
    cmd_o.burst.stream_last = seg_done && last_q;
    cmd_o.burst.client      = client_q;
    cmd_o.burst.user        = user_q;
    cmd_o.prot              = prot_q;
  end

  assign cmd_valid_o = seg_valid_q;
  assign emit        = seg_valid_q && cmd_ready_i;
  assign req_ready_o = !seg_valid_q || (cmd_ready_i && seg_done);
  assign load        = req_valid_i && req_ready_o;
  assign idle_o      = !seg_valid_q;

  // -------------------------------------------------------------------------------------------
  // Next state: load a new segment or advance by one burst
  // -------------------------------------------------------------------------------------------
  // The segment covers beats 0..end_off >> BeatOffWidth counted from its first beat
  assign end_off = (LenWidth + 1)'(jice_dma_beat_off(req_i.addr)) + (LenWidth + 1)'(req_i.len) -
                   (LenWidth + 1)'(1);

  always_comb begin
    seg_valid_d = seg_valid_q;
    if (emit && seg_done) begin
      seg_valid_d = 1'b0;
    end
    if (load) begin
      seg_valid_d = 1'b1;
    end
  end

  assign req_page = req_i.addr[AddrWidth-1:PageOffWidth];
  assign beat_sum = {1'b0, beat_q} + (PageBeatWidth + 1)'(blen_m1) + (PageBeatWidth + 1)'(1);

  // The only page increment here is of the page register; load selects the request's
  // precomputed increment, so no add sits behind the burst-length compare and the load decision
  assign page_inc_d = load ? req_page_inc_i : (page_q + PageNumWidth'(1));

  always_comb begin
    page_d   = beat_sum[PageBeatWidth] ? page_inc_q : page_q;
    beat_d   = beat_sum[PageBeatWidth-1:0];
    rem_m1_d = rem_m1_q - SegBeatWidth'(blen_m1) - SegBeatWidth'(1);
    first_d  = 1'b0;
    lo_d     = lo_q;
    hi_d     = hi_q;
    last_d   = last_q;
    client_d = client_q;
    user_d   = user_q;
    prot_d   = prot_q;
    if (load) begin
      page_d   = req_page;
      beat_d   = req_i.addr[PageOffWidth-1:BeatOffWidth];
      rem_m1_d = end_off[LenWidth:BeatOffWidth];
      first_d  = 1'b1;
      lo_d     = jice_dma_beat_off(req_i.addr);
      hi_d     = end_off[BeatOffWidth-1:0];
      last_d   = req_i.last;
      client_d = req_i.client;
      user_d   = req_i.user;
      prot_d   = req_prot_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= seg_valid_d;
    end
  end

  // Page number plus one (36 bits at 128-bit data), clocked while a segment is loaded or loads
  logic page_inc_en;
  logic page_inc_clk;

  assign page_inc_en = load || seg_valid_q;

  jice_clk_gate u_page_inc_cg (
    .clk_i    (clk_i),
    .en_i     (page_inc_en),
    .test_en_i(test_en_i),
    .clk_o    (page_inc_clk)
  );

  always_ff @(posedge page_inc_clk) begin
    page_inc_q <= page_inc_d;
  end

  // Segment registers (79 bits at 128-bit data), clocked only when a segment loads or a burst
  // leaves
  logic seg_en;
  logic seg_clk;

  assign seg_en = load || emit;

  jice_clk_gate u_seg_cg (
    .clk_i    (clk_i),
    .en_i     (seg_en),
    .test_en_i(test_en_i),
    .clk_o    (seg_clk)
  );

  always_ff @(posedge seg_clk) begin
    page_q   <= page_d;
    beat_q   <= beat_d;
    rem_m1_q <= rem_m1_d;
    first_q  <= first_d;
    lo_q     <= lo_d;
    hi_q     <= hi_d;
    last_q   <= last_d;
    client_q <= client_d;
    user_q   <= user_d;
    prot_q   <= prot_d;
  end

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(ReqLenNonZero_A, req_valid_i |-> (req_i.len != '0))
  `JICE_ASSERT(ReqPageInc_A,
               req_valid_i |-> (req_page_inc_i == req_i.addr[AddrWidth-1:PageOffWidth] + 1'b1))
  `JICE_ASSERT(ReqStable_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `JICE_ASSERT(CmdStable_A, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `JICE_ASSERT(PageIncValid_A,
               emit && beat_sum[PageBeatWidth] |-> (page_inc_q == page_q + PageNumWidth'(1)))
  `JICE_ASSERT(CmdNoPageCross_A, cmd_valid_o |-> !jice_dma_crosses_page(Cfg, cmd_o.addr,
                                                                        AxiLenWidth'(blen_m1)))
  `JICE_ASSERT(CmdAligned_A, cmd_valid_o |-> (jice_dma_beat_off(cmd_o.addr) == '0))
  // A one-beat burst that is both first and last of its segment keeps lo <= hi
  `JICE_ASSERT(CmdRange_A, cmd_valid_o && (blen_m1 == '0) |-> (cmd_o.burst.lo <= cmd_o.burst.hi))

endmodule : jice_rdma_split
