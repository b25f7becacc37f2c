// Write DMA burst buffer: holds the W beats of data bursts between the data path and the W
// channel, so that a data burst is committed to AW only once all of its beats are buffered and
// its W beats then never wait for the crypto core.
//
// Storage: BufBeats (two maximum bursts) positions in a jice_ram_2p, written in arrival order
// and read in the same order into a three-entry read FIFO. A beat is read only in a cycle after
// its write (used_q counts written beats) and a position is rewritten only after its read
// (beat_ready_o is low while every position is used), so a read never meets the write of its
// address. burst_ready_o is high while a burst whose last beat is in the buffer has not been
// committed; burst_commit_i takes one.
// Latency: beat accepted in cycle t -> burst_ready_o in t+1 for the last beat of a burst; the
// beat at beat_o in t+2 at the earliest (RAM read, read FIFO).
// Throughput: one beat in and one beat out per cycle.
// Handshakes: beat in and beat out are valid/ready; beat_ready_o depends on the fill level only.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_wdma_wbuf
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg)
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        test_en_i,  // opens the clock gates for scan
  // W beats of the data bursts from the data path (last: last beat of its burst)
  input  logic        beat_valid_i,
  output logic        beat_ready_o,
  input  jice_axi_w_t beat_i,
  // W beats to the W channel, in the same order
  output logic        beat_valid_o,
  input  logic        beat_ready_i,
  output jice_axi_w_t beat_o,
  // A whole burst is buffered and not yet committed; the bus side commits one
  output logic        burst_ready_o,
  input  logic        burst_commit_i,
  // Nothing buffered
  output logic        idle_o
);

  localparam int unsigned BeatWidth = $bits(jice_axi_w_t);
  // Two maximum bursts: one leaves on W while the next one fills
  localparam int unsigned BufBeats = 2 * AxiMaxBurstBeats;
  localparam int unsigned PtrWidth = $clog2(BufBeats);
  localparam int unsigned UsedWidth = $clog2(BufBeats + 1);
  // Read FIFO: one entry for the read in flight, two to cover the ready path
  localparam int unsigned RdFifoDepth = 3;
  localparam int unsigned RdCntWidth = $clog2(RdFifoDepth + 1);
  // Whole bursts not yet committed: at most one per buffered beat
  localparam int unsigned ReadyMax = BufBeats + RdFifoDepth;
  localparam int unsigned ReadyWidth = $clog2(ReadyMax + 1);

  `JICE_STATIC_ASSERT(BufPow2_A, BufBeats == (1 << PtrWidth),
                      "the burst buffer depth must be a power of two")

  logic                   wr_en;
  logic [PtrWidth-1:0]    wr_ptr_d;
  logic [PtrWidth-1:0]    wr_ptr_q;
  logic [PtrWidth-1:0]    rd_ptr_d;
  logic [PtrWidth-1:0]    rd_ptr_q;
  logic [UsedWidth-1:0]   used_d;      // positions written and not yet read
  logic [UsedWidth-1:0]   used_q;
  logic                   rd_issue;
  logic                   rd_pend_q;   // RAM read in flight
  logic                   rd_credit;
  logic [BeatWidth-1:0]   rd_data;
  jice_axi_w_t            rd_beat;
  logic                   fifo_in_ready;
  logic [RdCntWidth-1:0]  fifo_count;
  logic                   done_d;
  logic                   done_q;      // the last beat of a burst was written last cycle
  logic [ReadyWidth-1:0]  ready_d;     // whole bursts buffered and not committed
  logic [ReadyWidth-1:0]  ready_q;
  logic [PtrWidth-1:0]    ptr_span;    // positions from the read to the write pointer
  logic [UsedWidth-1:0]   used_span;

  // -------------------------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------------------------
  assign beat_ready_o = (used_q != UsedWidth'(BufBeats));
  assign wr_en        = beat_valid_i && beat_ready_o;
  assign done_d       = wr_en && beat_i.last;

  // -------------------------------------------------------------------------------------------
  // Read side: read ahead into the FIFO whatever is buffered; the FIFO takes the read in
  // flight and this one without looking at its output side
  // -------------------------------------------------------------------------------------------
  assign rd_credit = ((RdCntWidth + 1)'(fifo_count) + (RdCntWidth + 1)'(rd_pend_q)) <
                     (RdCntWidth + 1)'(RdFifoDepth);
  assign rd_issue  = (used_q != '0) && rd_credit;

  always_comb begin
    wr_ptr_d = wr_ptr_q + PtrWidth'(wr_en);
    rd_ptr_d = rd_ptr_q + PtrWidth'(rd_issue);
    used_d   = used_q + UsedWidth'(wr_en) - UsedWidth'(rd_issue);
  end

  // -------------------------------------------------------------------------------------------
  // Whole bursts: counted from the cycle after their last beat's write
  // -------------------------------------------------------------------------------------------
  always_comb begin
    ready_d = ready_q + ReadyWidth'(done_q) - ReadyWidth'(burst_commit_i);
  end

  assign burst_ready_o = (ready_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      used_q    <= '0;
      rd_pend_q <= 1'b0;
      done_q    <= 1'b0;
      ready_q   <= '0;
    end else begin
      wr_ptr_q  <= wr_ptr_d;
      rd_ptr_q  <= rd_ptr_d;
      used_q    <= used_d;
      rd_pend_q <= rd_issue;
      done_q    <= done_d;
      ready_q   <= ready_d;
    end
  end

  jice_ram_2p #(
    .Depth(BufBeats),
    .Width(BeatWidth)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(beat_i),
    .rd_en_i  (rd_issue),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(rd_data)
  );

  assign rd_beat = jice_axi_w_t'(rd_data);

  jice_fifo #(
    .T    (jice_axi_w_t),
    .Depth(RdFifoDepth)
  ) u_rd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rd_pend_q),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (rd_beat),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (beat_o),
    .count_o    (fifo_count)
  );

  assign idle_o = (used_q == '0) && !rd_pend_q && (fifo_count == '0) && !done_q && (ready_q == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(BeatInStable_A, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  `JICE_ASSERT(BeatOutStable_A, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `JICE_ASSERT(UsedMax_A, used_q <= UsedWidth'(BufBeats))
  // The positions between the read and the write pointer are the used ones
  assign ptr_span  = wr_ptr_q - rd_ptr_q;
  assign used_span = (used_q == UsedWidth'(BufBeats)) ? UsedWidth'(BufBeats) : UsedWidth'(ptr_span);
  `JICE_ASSERT(PtrUsed_A, used_span == used_q)
  `JICE_ASSERT(RdFifoNoOverflow_A, rd_pend_q |-> fifo_in_ready)
  // A burst is committed only when it is whole in the buffer; the count never wraps
  `JICE_ASSERT(CommitReady_A, burst_commit_i |-> burst_ready_o)
  `JICE_ASSERT(ReadyMax_A, ready_q <= ReadyWidth'(ReadyMax))

endmodule : jice_wdma_wbuf
