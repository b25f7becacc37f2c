// Block assembler of the formatter: turns the read stream (DataWidth-bit words in bus order) into
// 16-byte blocks in block order, bytes past the valid count zero.
//
// DataWidth 128: one word is one block. DataWidth 64: the first word of a block is held in a
// register and the block leaves with the second word, or alone when the stream ends on it.
// Every stream starts on a block boundary (the read DMA packs each stream from byte 0), so a
// block never mixes two streams. err of a block is the OR of its words' error flags. The lower
// half register has its own clock gate.
// Latency: none (a block leaves with its last word; the formatter's input FIFO registers the
// words). Throughput: one block per cycle.
// Handshakes: valid/ready; rd_data_ready_o follows blk_ready_i for a word that completes a
// block.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_fmt_blk
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,  // clock gate open for scan
  // read stream words (IV, AAD, text and tag clients)
  input  logic          rd_data_valid_i,
  output logic          rd_data_ready_o,
  input  jice_rd_data_t rd_data_i,
  // blocks
  output logic          blk_valid_o,
  input  logic          blk_ready_i,
  output fmt_blk_t      blk_o
);

  `JICE_STATIC_ASSERT(DataWidthCheck_A, (DataWidth == 64) || (DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  // Bus-order word with the bytes at and above nbytes cleared
  function automatic logic [DataWidth-1:0] fmt_mask_word(logic [DataWidth-1:0] data,
                                                         logic [BeatCntWidth-1:0] nbytes);
    logic [DataWidth-1:0] y;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      y[8*i+:8] = (BeatCntWidth'(i) < nbytes) ? data[8*i+:8] : 8'h00;
    end
    return y;
  endfunction

  logic [DataWidth-1:0] word_masked;

  assign word_masked = fmt_mask_word(rd_data_i.data, rd_data_i.nbytes);

  if (DataWidth == 128) begin : g_w128
    /* verilator lint_off UNUSEDSIGNAL */  // no register at DataWidth 128
    logic unused_clk;
    assign unused_clk = ^{clk_i, rst_ni, test_en_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign blk_valid_o   = rd_data_valid_i;
    assign rd_data_ready_o = blk_ready_i;
    assign blk_o.data    = jice_bswap128(word_masked);
    assign blk_o.nbytes  = BlkCntWidth'(rd_data_i.nbytes);
    assign blk_o.last    = rd_data_i.last;
    assign blk_o.err     = rd_data_i.err;
    assign blk_o.client  = rd_data_i.client;
    assign blk_o.user    = rd_data_i.user;
  end else begin : g_w64
    // Lower half of a block: bytes 0..7 of the block, bus order
    logic half_d;
    logic half_q;
    logic [63:0] lo_q;
    logic lo_err_q;
    logic emit;
    logic hold_lo;
    logic lo_clk;

    // A word completes a block when it is the upper half or the stream's last word
    assign emit            = half_q || rd_data_i.last;
    assign blk_valid_o     = rd_data_valid_i && emit;
    assign rd_data_ready_o = emit ? blk_ready_i : 1'b1;
    assign hold_lo         = rd_data_valid_i && !emit;

    always_comb begin
      blk_o.client = rd_data_i.client;
      blk_o.user   = rd_data_i.user;
      blk_o.last   = rd_data_i.last;
      if (half_q) begin
        blk_o.data   = jice_bswap128({word_masked, lo_q});
        blk_o.nbytes = BlkCntWidth'(8) + BlkCntWidth'(rd_data_i.nbytes);
        blk_o.err    = lo_err_q || rd_data_i.err;
      end else begin
        blk_o.data   = jice_bswap128({64'h0, word_masked});
        blk_o.nbytes = BlkCntWidth'(rd_data_i.nbytes);
        blk_o.err    = rd_data_i.err;
      end
    end

    always_comb begin
      half_d = half_q;
      if (hold_lo) begin
        half_d = 1'b1;
      end else if (blk_valid_o && blk_ready_i) begin
        half_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_q <= 1'b0;
      end else begin
        half_q <= half_d;
      end
    end

    jice_clk_gate u_lo_cg (
      .clk_i    (clk_i),
      .en_i     (hold_lo),
      .test_en_i(test_en_i),
      .clk_o    (lo_clk)
    );

    always_ff @(posedge lo_clk) begin
      lo_q     <= word_masked;
      lo_err_q <= rd_data_i.err;
    end

    // The lower half is a full word; the upper half belongs to the same stream
    `JICE_ASSERT(LoFull_A, hold_lo |-> rd_data_i.nbytes == BeatCntWidth'(DataBytes))
  end

  logic data_wait;
  logic data_client_ok;
  logic data_nbytes_ok;
  logic data_full;

  assign data_wait      = rd_data_valid_i && !rd_data_ready_o;
  assign data_client_ok = (rd_data_i.client == RD_IV) || (rd_data_i.client == RD_AAD) ||
                          (rd_data_i.client == RD_TEXT) || (rd_data_i.client == RD_TAG);
  assign data_nbytes_ok = (rd_data_i.nbytes != '0) &&
                          (rd_data_i.nbytes <= BeatCntWidth'(DataBytes));
  assign data_full      = (rd_data_i.nbytes == BeatCntWidth'(DataBytes));

  `JICE_ASSERT(DataStable_A, data_wait |=> rd_data_valid_i && $stable(rd_data_i))
  `JICE_ASSERT(DataClient_A, rd_data_valid_i |-> data_client_ok)
  `JICE_ASSERT(DataNbytes_A, rd_data_valid_i |-> data_nbytes_ok)
  // Every word but the last of a stream is full
  `JICE_ASSERT(DataFull_A, rd_data_valid_i && !rd_data_i.last |-> data_full)

endmodule : jice_fmt_blk
