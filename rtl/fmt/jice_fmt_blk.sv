// Block assembler of the formatter: turns the read stream (DataWidth-bit words in bus order) into
// 16-byte blocks in block order, bytes past the valid count zero.
//
// DataWidth 128: one word is one block. DataWidth 64: the first word of a block is held in a
// register and the block leaves with the second word, or alone when the stream ends on it.
// Every stream starts on a block boundary (the read DMA packs each stream from byte 0), so a
// block never mixes two streams. err of a block is the OR of its words' error flags.
// Latency: one cycle (spill register at the output). Throughput: one block per cycle.
// Handshakes: valid/ready; rd_data_ready_o does not depend on blk_ready_i (spill register).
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

  logic spill_valid;
  logic spill_ready;
  fmt_blk_t spill_blk;
  logic [DataWidth-1:0] word_masked;

  assign word_masked = fmt_mask_word(rd_data_i.data, rd_data_i.nbytes);

  if (DataWidth == 128) begin : g_w128
    assign spill_valid      = rd_data_valid_i;
    assign rd_data_ready_o  = spill_ready;
    assign spill_blk.data   = jice_bswap128(word_masked);
    assign spill_blk.nbytes = BlkCntWidth'(rd_data_i.nbytes);
    assign spill_blk.last   = rd_data_i.last;
    assign spill_blk.err    = rd_data_i.err;
    assign spill_blk.client = rd_data_i.client;
    assign spill_blk.user   = rd_data_i.user;
  end else begin : g_w64
    // Lower half of a block: bytes 0..7 of the block, bus order
    logic half_d;
    logic half_q;
    logic [63:0] lo_q;
    logic lo_err_q;
    logic emit;
    logic hold_lo;

    // A word completes a block when it is the upper half or the stream's last word
    assign emit            = half_q || rd_data_i.last;
    assign spill_valid     = rd_data_valid_i && emit;
    assign rd_data_ready_o = emit ? spill_ready : 1'b1;
    assign hold_lo         = rd_data_valid_i && !emit;

    always_comb begin
      spill_blk.client = rd_data_i.client;
      spill_blk.user   = rd_data_i.user;
      spill_blk.last   = rd_data_i.last;
      if (half_q) begin
        spill_blk.data   = jice_bswap128({word_masked, lo_q});
        spill_blk.nbytes = BlkCntWidth'(8) + BlkCntWidth'(rd_data_i.nbytes);
        spill_blk.err    = lo_err_q || rd_data_i.err;
      end else begin
        spill_blk.data   = jice_bswap128({64'h0, word_masked});
        spill_blk.nbytes = BlkCntWidth'(rd_data_i.nbytes);
        spill_blk.err    = rd_data_i.err;
      end
    end

    always_comb begin
      half_d = half_q;
      if (hold_lo) begin
        half_d = 1'b1;
      end else if (spill_valid && spill_ready) begin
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

    always_ff @(posedge clk_i) begin
      if (hold_lo) begin
        lo_q     <= word_masked;
        lo_err_q <= rd_data_i.err;
      end
    end

    // The lower half is a full word; the upper half belongs to the same stream
    `JICE_ASSERT(LoFull_A, hold_lo |-> rd_data_i.nbytes == BeatCntWidth'(DataBytes))
  end

  jice_spill_reg #(
    .T(fmt_blk_t)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (spill_valid),
    .in_ready_o (spill_ready),
    .in_data_i  (spill_blk),
    .out_valid_o(blk_valid_o),
    .out_ready_i(blk_ready_i),
    .out_data_o (blk_o)
  );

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
