// Write DMA data path: turns the packed output byte stream of each job into W beats at the byte
// lanes of the destination, one beat per cycle, following the data-burst commands.
//
// Downsizer: with DataWidth 64 each 128-bit output block gives one or two bus words (two when it
// holds more than eight bytes). Realignment: the word holding the next stream byte sits in the
// carry register cur_q; a beat takes its bytes from cur_q and, when it runs past the end of
// cur_q, from the next input word, through one funnel shift by (first lane - stream offset)
// mod DataBytes. Each job starts on a fresh word.
// Latency: output block accepted in cycle t -> beat at the beat FIFO output in t+2 at the
// earliest. Throughput: one beat per cycle.
// Handshakes: oblk, cmd and beat are valid/ready; beat_o.last marks the last beat of a burst
// (the burst buffer behind the data path counts whole bursts by it).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_wdma_types.svh"
module jice_wdma_wdata
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_w_t = `JICE_AXI_W_T(Cfg),
  localparam type jice_wdma_w_cmd_t = `JICE_WDMA_W_CMD_T(Cfg)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             test_en_i,  // opens the clock gates for scan
  // Output blocks from the crypto core
  input  logic             oblk_valid_i,
  output logic             oblk_ready_o,
  input  jice_oblk_t       oblk_i,
  // Data-burst commands from the address generator
  input  logic             cmd_valid_i,
  output logic             cmd_ready_o,
  input  jice_wdma_w_cmd_t cmd_i,
  // W beats of the data bursts
  output logic             beat_valid_o,
  input  logic             beat_ready_i,
  output jice_axi_w_t      beat_o,
  // Nothing buffered
  output logic             idle_o
);

  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned DataBytes = jice_data_bytes(Cfg);
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned FifoCntWidth = $clog2(FifoDepth + 1);
  localparam int unsigned HalfBytes = BlockBytes / 2;

  `JICE_STATIC_ASSERT(DataWidthLegal_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  // Byte enables of bytes lo..hi of a beat (lo <= hi)
  function automatic logic [DataBytes-1:0] jice_dma_byte_mask(logic [BeatOffWidth-1:0] lo,
                                                              logic [BeatOffWidth-1:0] hi);
    logic [DataBytes-1:0] mask;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      mask[i] = (BeatOffWidth'(i) >= lo) && (BeatOffWidth'(i) <= hi);
    end
    return mask;
  endfunction

  // Output block FIFO and bus words
  logic                    ob_valid;
  logic                    ob_ready;
  // With DataWidth 128 the block byte count is not needed: the commands carry the byte lanes
  /* verilator lint_off UNUSEDSIGNAL */
  jice_oblk_t              ob;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FifoCntWidth-1:0] ob_count;
  logic                    word_valid;
  logic                    word_pop;
  logic [DataWidth-1:0]    word;
  logic                    word_last;
  logic                    half_d;      // DataWidth 64: upper half of the block is next
  logic                    half_q;

  // Realignment state
  logic [3:0]              beat_d;      // beat index inside the burst
  logic [3:0]              beat_q;
  logic [BeatOffWidth-1:0] off_d;       // stream byte offset of the next byte in its word
  logic [BeatOffWidth-1:0] off_q;
  logic                    have_d;      // cur_q holds the word of the next byte
  logic                    have_q;
  logic [DataWidth-1:0]    cur_q;
  logic                    cur_last_q;  // cur_q is the last word of the job

  // Current beat
  logic                      last_beat;
  logic                      job_end;
  logic [BeatOffWidth-1:0]   lo;
  logic [BeatOffWidth-1:0]   hi;
  logic [BeatOffWidth:0]     nbytes;
  logic [BeatOffWidth:0]     off_sum;
  logic                      need_next;
  logic                      need_pop;
  logic                      fire;
  logic [BeatOffWidth-1:0]   rot;
  logic [DataWidth-1:0]      lo_word;
  logic [DataWidth-1:0]      hi_src;
  logic [2*DataWidth-1:0]    funnel;
  logic [DataBytes-1:0]      strb;
  jice_axi_w_t               beat;
  logic                      bf_ready;
  logic [FifoCntWidth-1:0]   bf_count;

  jice_fifo #(
    .T    (jice_oblk_t),
    .Depth(FifoDepth)
  ) u_oblk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (oblk_valid_i),
    .in_ready_o (oblk_ready_o),
    .in_data_i  (oblk_i),
    .out_valid_o(ob_valid),
    .out_ready_i(ob_ready),
    .out_data_o (ob),
    .count_o    (ob_count)
  );

  // -------------------------------------------------------------------------------------------
  // Downsizer: blocks to bus words
  // -------------------------------------------------------------------------------------------
  if (DataWidth == BlockBits) begin : g_full_width
    assign word_valid = ob_valid;
    assign word       = ob.data;
    assign word_last  = ob.last;
    assign ob_ready   = word_pop;
    assign half_d     = 1'b0;
  end else begin : g_downsize
    logic single;  // the block holds at most one bus word of bytes
    assign single     = (ob.nbytes <= BlkCntWidth'(HalfBytes));
    assign word_valid = ob_valid;
    assign word       = half_q ? ob.data[BlockBits-1:DataWidth] : ob.data[DataWidth-1:0];
    assign word_last  = ob.last && (half_q || single);
    assign ob_ready   = word_pop && (half_q || single);
    always_comb begin
      half_d = half_q;
      if (word_pop) begin
        half_d = !half_q && !single;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Beat lanes and realignment
  // -------------------------------------------------------------------------------------------
  assign last_beat = (beat_q == cmd_i.len);
  assign job_end   = last_beat && cmd_i.job_last;

  always_comb begin
    lo     = (beat_q == 4'd0) ? cmd_i.lo : '0;
    hi     = last_beat ? cmd_i.hi : '1;
    nbytes = (BeatOffWidth + 1)'(DataBytes);
    if (beat_q == 4'd0) begin
      nbytes = cmd_i.first_n;
    end else if (last_beat) begin
      nbytes = cmd_i.last_n;
    end
  end

  // The beat runs past the end of the word of its first byte when off + nbytes > DataBytes.
  // Without a word in cur_q the next byte starts a word (off_q = 0), so one input word serves.
  assign off_sum   = {1'b0, off_q} + nbytes;
  assign need_next = (off_sum > (BeatOffWidth + 1)'(DataBytes));
  assign need_pop  = !have_q || need_next;
  assign fire      = cmd_valid_i && bf_ready && (!need_pop || word_valid);
  assign word_pop  = fire && need_pop;

  // Lane j of the beat holds stream byte (off + j - lo) counted from the start of lo_word:
  // lanes below rot take it from lo_word, lanes from rot up from the word after it when the
  // first byte sits at a higher offset than its lane (lo < off), else from lo_word again.
  assign lo_word = have_q ? cur_q : word;
  assign hi_src  = (lo < off_q) ? word : lo_word;
  assign rot     = lo - off_q;
  assign funnel  = {hi_src, lo_word} << (8 * rot);
  assign strb    = jice_dma_byte_mask(lo, hi);

  always_comb begin
    beat.strb = strb;
    beat.last = last_beat;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      beat.data[8*i+:8] = strb[i] ? funnel[DataWidth+8*i+:8] : 8'h00;
    end
  end

  always_comb begin
    beat_d = beat_q;
    off_d  = off_q;
    have_d = have_q;
    if (fire) begin
      beat_d = last_beat ? 4'd0 : beat_q + 4'd1;
      // A job ends on a word boundary of its own stream: the next job starts on a fresh word
      off_d  = job_end ? '0 : off_sum[BeatOffWidth-1:0];
      have_d = !job_end && (off_sum[BeatOffWidth-1:0] != '0);
    end
  end

  assign cmd_ready_o = fire && last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 4'd0;
      off_q  <= '0;
      have_q <= 1'b0;
      half_q <= 1'b0;
    end else begin
      beat_q <= beat_d;
      off_q  <= off_d;
      have_q <= have_d;
      half_q <= half_d;
    end
  end

  // Carry word, clocked only when a word is taken
  logic cur_clk;

  jice_clk_gate u_cur_cg (
    .clk_i    (clk_i),
    .en_i     (word_pop),
    .test_en_i(test_en_i),
    .clk_o    (cur_clk)
  );

  always_ff @(posedge cur_clk) begin
    cur_q      <= word;
    cur_last_q <= word_last;
  end

  jice_fifo #(
    .T    (jice_axi_w_t),
    .Depth(FifoDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (fire),
    .in_ready_o (bf_ready),
    .in_data_i  (beat),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (beat_o),
    .count_o    (bf_count)
  );

  assign idle_o = (ob_count == '0) && !have_q && !half_q && (beat_q == 4'd0) && (bf_count == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(OblkStable_A, oblk_valid_i && !oblk_ready_o |=> oblk_valid_i && $stable(oblk_i))
  `JICE_ASSERT(
    OblkBytes_A,
    oblk_valid_i |-> (oblk_i.nbytes != '0) && (oblk_i.nbytes <= BlkCntWidth'(BlockBytes)))
  `JICE_ASSERT(OblkPacked_A,
               oblk_valid_i && !oblk_i.last |-> (oblk_i.nbytes == BlkCntWidth'(BlockBytes)))
  `JICE_ASSERT(CmdStable_A, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))
  `JICE_ASSERT(BeatInBurst_A, cmd_valid_i |-> (beat_q <= cmd_i.len))
  `JICE_ASSERT(
    BeatBytes_A,
    fire |-> (nbytes == (BeatOffWidth + 1)'(hi) - (BeatOffWidth + 1)'(lo) + (BeatOffWidth + 1)'(1)))
  // Without a word in cur_q the next byte is the first of a word
  `JICE_ASSERT(FreshWordOffset_A, !have_q |-> (off_q == '0))
  // The segments of a job hold exactly the bytes of its output blocks: the last beat of the job
  // uses the job's last word, and no beat reaches into the next job's words
  `JICE_ASSERT(JobEndsOnLastWord_A, fire && job_end |-> (word_pop ? word_last : cur_last_q))
  `JICE_ASSERT(NoReadPastJob_A, fire && have_q && need_next |-> !cur_last_q)

endmodule : jice_wdma_wdata
