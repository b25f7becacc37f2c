// Read DMA packer (gather realignment): concatenates the valid bytes of the beats of one stream
// into full DataWidth words in bus order, with the stream's last word partial.
//
// A carry register holds cnt (0..DataBytes-1) bytes of the word being built at byte positions
// 0..cnt-1. A beat with valid bytes lo..hi is masked, rotated by cnt-lo bytes so that byte lo
// lands on position cnt, and merged above the carry. When the carry and the beat reach
// DataBytes bytes, the full word leaves and the rotated beat's bytes that wrapped to positions
// 0.. stay as the new carry. On the stream's last beat the remaining bytes leave too; if they do
// not fit in the word that leaves with that beat, one extra cycle sends them and holds the input.
//
// err of a word is the OR of the error flags of the beats that gave it bytes. Bytes above
// nbytes are zero. client and user come from the beat that completes the word.
// Latency: one cycle (output register). Throughput: one beat in and at most one word out per
// cycle, plus one cycle per stream whose remainder needs the extra word.
// Handshakes: beat and data are valid/ready; beat_ready_o depends on data_ready_i.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_rdma_types.svh"
module jice_rdma_pack
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_rdma_beat_t = `JICE_RDMA_BEAT_T(Cfg)
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            test_en_i,  // opens the clock gates for scan
  // Beats in request order
  input  logic            beat_valid_i,
  output logic            beat_ready_o,
  input  jice_rdma_beat_t beat_i,
  // Packed stream words
  output logic            data_valid_o,
  input  logic            data_ready_i,
  output jice_rd_data_t   data_o,
  // Nothing held
  output logic            idle_o
);

  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned DataBytes = jice_data_bytes(Cfg);
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg);
  localparam int unsigned CntWidth = BeatOffWidth + 1;  // bytes of carry plus beat, 0..2*DB-1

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

  // Rotate a bus-order word towards higher byte positions by sh bytes (log-depth barrel)
  function automatic logic [DataWidth-1:0] rotl_bytes(logic [DataWidth-1:0] x,
                                                      logic [BeatOffWidth-1:0] sh);
    logic [DataWidth-1:0] y;
    y = x;
    for (int unsigned k = 0; k < BeatOffWidth; k++) begin
      if (sh[k]) begin
        y = (y << (8 * (1 << k))) | (y >> (DataWidth - 8 * (1 << k)));
      end
    end
    return y;
  endfunction

  // Expand a byte mask to a bit mask
  function automatic logic [DataWidth-1:0] bit_mask(logic [DataBytes-1:0] bytes);
    logic [DataWidth-1:0] m;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      m[8*i+:8] = {8{bytes[i]}};
    end
    return m;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Declarations
  // -------------------------------------------------------------------------------------------
  logic                    adv;                      // output register free or leaving
  logic                    take;                     // a beat is consumed
  logic                    emit;                     // a word is loaded into the output register
  logic [BeatOffWidth-1:0] cnt_d;                    // bytes in the carry
  logic [BeatOffWidth-1:0] cnt_q;
  logic [DataWidth-1:0]    carry_d;
  logic [DataWidth-1:0]    carry_q;
  logic                    carry_err_d;
  logic                    carry_err_q;
  logic                    flush_d;                  // the stream's remainder word is still to go
  logic                    flush_q;
  logic                    out_valid_d;
  logic                    out_valid_q;
  jice_rd_data_t           out_d;
  jice_rd_data_t           out_q;

  logic [CntWidth-1:0]     beat_bytes;               // hi - lo + 1
  logic [CntWidth-1:0]     sum;                      // cnt + beat_bytes
  logic                    full;                     // sum >= DataBytes
  logic [BeatOffWidth-1:0] left;                     // sum - DataBytes if full: carry bytes
  logic [BeatOffWidth-1:0] shift;                    // cnt - lo
  logic [DataWidth-1:0]    rot;                      // masked beat at positions cnt.. (wrapping)
  logic [DataBytes-1:0]    below_cnt;                // byte positions held by the carry
  logic [DataWidth-1:0]    merged;                   // carry below cnt, rotated beat above
  logic                    carry_err_v;              // carry holds bytes of an error beat

  // -------------------------------------------------------------------------------------------
  // Datapath
  // -------------------------------------------------------------------------------------------
  assign beat_bytes  = CntWidth'(beat_i.hi) - CntWidth'(beat_i.lo) + CntWidth'(1);
  assign sum         = CntWidth'(cnt_q) + beat_bytes;
  assign full        = sum[BeatOffWidth];
  assign left        = sum[BeatOffWidth-1:0];
  assign shift       = cnt_q - beat_i.lo;
  // Masking before the rotation keeps every position outside the beat's bytes zero, so bytes
  // above the end of a partial word are zero without a second mask.
  assign rot         = rotl_bytes(beat_i.data & bit_mask(jice_dma_byte_mask(beat_i.lo, beat_i.hi)),
                                  shift);
  assign carry_err_v = carry_err_q && (cnt_q != '0);

  always_comb begin
    for (int unsigned i = 0; i < DataBytes; i++) begin
      below_cnt[i] = (BeatOffWidth'(i) < cnt_q);
    end
  end

  // In the remainder cycle no beat is merged: positions from cnt up are zero
  assign merged = (carry_q & bit_mask(below_cnt)) | (flush_q ? '0 : (rot & ~bit_mask(below_cnt)));

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  assign adv          = !out_valid_q || data_ready_i;
  assign beat_ready_o = adv && !flush_q;
  assign take         = beat_valid_i && beat_ready_o;
  assign emit         = (adv && flush_q) || (take && (full || beat_i.last));

  always_comb begin
    cnt_d       = cnt_q;
    carry_d     = carry_q;
    carry_err_d = carry_err_q;
    flush_d     = flush_q;
    if (adv && flush_q) begin
      cnt_d       = '0;
      carry_err_d = 1'b0;
      flush_d     = 1'b0;
    end else if (take) begin
      if (full) begin
        // The full word leaves; the wrapped bytes of the beat become the carry
        cnt_d       = left;
        carry_d     = rot;
        carry_err_d = beat_i.err && (left != '0);
        flush_d     = beat_i.last && (left != '0);
      end else if (beat_i.last) begin
        cnt_d       = '0;
        carry_err_d = 1'b0;
      end else begin
        cnt_d       = left;
        carry_d     = merged;
        carry_err_d = carry_err_v || beat_i.err;
      end
    end
  end

  always_comb begin
    out_valid_d = out_valid_q;
    if (adv) begin
      out_valid_d = emit;
    end
  end

  always_comb begin
    out_d      = out_q;
    out_d.data = merged;
    if (flush_q) begin
      // Remainder word: client and user stay those of the word before, from the same beat
      out_d.nbytes = BeatCntWidth'(cnt_q);
      out_d.last   = 1'b1;
      out_d.err    = carry_err_v;
    end else begin
      out_d.nbytes = full ? BeatCntWidth'(DataBytes) : BeatCntWidth'(left);
      out_d.last   = beat_i.last && (!full || (left == '0));
      out_d.err    = carry_err_v || beat_i.err;
      out_d.client = beat_i.client;
      out_d.user   = beat_i.user;
    end
  end

  assign data_valid_o = out_valid_q;
  assign data_o       = out_q;
  assign idle_o       = !out_valid_q && (cnt_q == '0) && !flush_q;

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q       <= '0;
      carry_err_q <= 1'b0;
      flush_q     <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      cnt_q       <= cnt_d;
      carry_err_q <= carry_err_d;
      flush_q     <= flush_d;
      out_valid_q <= out_valid_d;
    end
  end

  // The carry and the output register, each clocked only when it loads
  logic carry_clk;
  logic out_en;
  logic out_clk;

  assign out_en = adv && emit;

  jice_clk_gate u_carry_cg (
    .clk_i    (clk_i),
    .en_i     (take),
    .test_en_i(test_en_i),
    .clk_o    (carry_clk)
  );

  always_ff @(posedge carry_clk) begin
    carry_q <= carry_d;
  end

  jice_clk_gate u_out_cg (
    .clk_i    (clk_i),
    .en_i     (out_en),
    .test_en_i(test_en_i),
    .clk_o    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_q <= out_d;
  end

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(BeatRange_A, beat_valid_i |-> (beat_i.lo <= beat_i.hi))
  `JICE_ASSERT(BeatStable_A, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  `JICE_ASSERT(DataStable_A, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_o))
  `JICE_ASSERT(
    DataBytesRange_A,
    data_valid_o |-> (data_o.nbytes != '0) && (data_o.nbytes <= BeatCntWidth'(DataBytes)))
  // Every word but the last of a stream is full
  `JICE_ASSERT(DataFullWord_A,
               data_valid_o && !data_o.last |-> (data_o.nbytes == BeatCntWidth'(DataBytes)))
  // The remainder cycle always has bytes to send
  `JICE_ASSERT(FlushBytes_A, flush_q |-> (cnt_q != '0))

endmodule : jice_rdma_pack
