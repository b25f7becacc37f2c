// Crypto core: AES pipeline, delay FIFO, keystream XOR, GHASH and the output sides of the
// look-aside and inline item streams of Jerez-ICE.
//
// AES input, one item per cycle by priority: an inline item (in the cycle it is valid, if its
// credits allow), the lent hk_aes slot, a look-aside item. Each item enters the AES (counter
// block and key; cipher enabled for J0 and TEXT only) and the delay FIFO with its stream; each
// AES output pops one delay entry. TEXT: out = data XOR keystream, bytes past nbytes zeroed (all
// zero for an error status), to the stream's output FIFO (bus order) and, as ciphertext, to
// GHASH; AAD and LEN: data to GHASH; J0: keystream to the stream's tag unit; job_last items: job
// info to it. Credits per stream (jice_gcm_out) admit an item only with room for every entry it
// will write. Look-aside GHASH blocks wait in the pending FIFO (no credit: lent slots are granted
// only with room); inline blocks go straight to GHASH, which gives them priority. Lent GHASH
// slots: ivh (id 0) and hk_mul (id 1) through a round-robin arbiter and a spill register.
// The AES and GHASH clock is gated after IdleCycles quiet cycles; an input or inl_busy_i reopens
// it, and an input waits one cycle (ready low) while the gate opens.
// Latency (AES LA, q lanes, multiplier L): item in -> output block LA + 1; LEN item in -> job
// result LA + q + L (inline) or LA + q + L + 1 (look-aside, pending FIFO).
// Handshakes: valid/ready on every input and output stream; lent results are pulses.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_gcm_core
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;
  import jice_ghash_pkg::*;
  import jice_gcm_core_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,           // forces the clock gate open
  // look-aside items from the formatter
  input  logic          item_valid_i,
  output logic          item_ready_o,
  input  jice_item_t    item_i,
  input  jice_aes_op_t  aes_op_i,
  // look-aside H powers, one per data hash, pushed no later than the hash's first item
  input  logic          hpow_valid_i,
  output logic          hpow_ready_o,
  input  jice_hpow_t    hpow_i,
  // formatter IV hash (lent GHASH slots) and its result
  input  logic          ivh_valid_i,
  output logic          ivh_ready_o,
  input  jice_ghlend_t  ivh_i,
  output logic          ivh_res_valid_o,
  output logic [127:0]  ivh_res_o,
  // H-power unit: lent AES slot and result
  input  logic          hk_aes_valid_i,
  output logic          hk_aes_ready_o,
  input  jice_aeslend_t hk_aes_i,
  output logic          hk_aes_res_valid_o,
  output logic [127:0]  hk_aes_res_o,
  // H-power unit: lent GHASH raw product and result
  input  logic          hk_mul_valid_i,
  output logic          hk_mul_ready_o,
  input  jice_ghlend_t  hk_mul_i,
  output logic          hk_mul_res_valid_o,
  output logic [127:0]  hk_mul_res_o,
  // look-aside output blocks to the write DMA
  output logic          oblk_valid_o,
  input  logic          oblk_ready_i,
  output jice_oblk_t    oblk_o,
  // look-aside job results to the write DMA
  output logic          jres_valid_o,
  input  logic          jres_ready_i,
  output jice_jres_t    jres_o,
  // inline items from the inline port, with priority at the AES input
  input  logic          inl_item_valid_i,
  output logic          inl_item_ready_o,
  input  jice_item_t    inl_item_i,
  input  jice_aes_op_t  inl_aes_op_i,
  // inline H powers, one per frame, pushed no later than the frame's first item
  input  logic          inl_hpow_valid_i,
  output logic          inl_hpow_ready_o,
  input  jice_hpow_t    inl_hpow_i,
  // inline text output blocks, in frame order
  output logic          inl_oblk_valid_o,
  input  logic          inl_oblk_ready_i,
  output jice_oblk_t    inl_oblk_o,
  // inline frame results (ICV or tag check), one per frame in order
  output logic          inl_res_valid_o,
  input  logic          inl_res_ready_i,
  output jice_jres_t    inl_res_o,
  // the inline port holds a frame: keep the clock gate open for its items
  input  logic          inl_busy_i,
  // no item, lent operation or result in flight
  output logic          idle_o
);

  // -----------------------------------------------------------------------------------------------
  // Depths from the configuration (doc/core.rst, section "Credits and FIFO depths"): every buffer
  // that an AES output writes without a stall has at least as many entries as the credit loop of
  // its producer is long, so that the credits never stop a sustained stream.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned Lanes = Cfg.GhashLanes;
  localparam int unsigned MulStages = Cfg.GhashMulStages;
  localparam int unsigned AesLatency = jice_aes_latency(Cfg.AesUnrolled, Cfg.AesKeySizes);
  localparam int unsigned AesInFlight = jice_aes_max_in_flight(Cfg.AesUnrolled, Cfg.AesKeySizes);
  // Delay FIFO: one entry per AES slot in flight, plus the cycle of the credit return
  localparam int unsigned DlyDepth = AesInFlight + 4;
  // Output blocks (each stream): the credit loop is the AES latency plus the push, pop and return
  // cycles
  localparam int unsigned OblkDepth = AesInFlight + 4;
  // Look-aside E(K,J0), job info and hash FIFOs: one entry per job tag
  localparam int unsigned JobDepth = Cfg.MaxJobs;
  // Look-aside H powers waiting for the first block of their hash to leave the look-ahead (512
  // bits each at q = 4): one hash per eight items in the AES, the pending FIFO and the q - 1
  // look-ahead, plus two
  localparam int unsigned HpowDepth = (AesInFlight + Lanes + 2 + 7) / 8 + 2;
  // Inline E(K,J0), job info and hash FIFOs: the frames of MinFrameItems items that enter while a
  // frame holds its E(K,J0) credit (its items, the AES, the look-ahead, the multiplier, the tag)
  localparam int unsigned InlFrameDepth = (AesInFlight + Lanes + MulStages + 2 +
                                           2 * MinFrameItems - 1) / MinFrameItems;
  // Inline H powers: the frames that enter while one frame's powers wait, from their push (up to
  // two cycles before its J0) to its first block leaving the look-ahead, plus one
  localparam int unsigned InlHpowDepth = (AesInFlight + Lanes + 3 + MinFrameItems - 1) /
                                         MinFrameItems + 1;
  // GHASH pending FIFO (look-aside): a lent slot is granted while it holds fewer than
  // LendBurst + 1 blocks; the inline stream's drain after its last block adds at most q - 1
  localparam int unsigned PendDepth = LendBurst + 1 + Lanes;
  localparam int unsigned LendLimit = PendDepth - Lanes;

  `JICE_STATIC_ASSERT(AesLatency_A, !Cfg.AesUnrolled || (AesLatency >= 4),
                      "the delay FIFO output needs an AES latency of at least 4 cycles")
  `JICE_STATIC_ASSERT(LanesRange_A, (Lanes >= 1) && (Lanes <= MaxLanes),
                      "Cfg.GhashLanes must be 1..8")
  `JICE_STATIC_ASSERT(PendDepth_A, LendLimit >= 2,
                      "LendBurst must be at least 1 (pending FIFO room for a lent slot)")
  `JICE_STATIC_ASSERT(MaxJobsRange_A, Cfg.MaxJobs >= 1,
                      "Cfg.MaxJobs must be at least 1 (job FIFO depth)")
  `JICE_STATIC_ASSERT(InlDepth_A, (InlFrameDepth >= 2) && (InlHpowDepth >= 2),
                      "MinFrameItems too large for Cfg.GhashLanes: inline FIFOs below two entries")

  localparam int unsigned AesCntWidth = $clog2(AesInFlight + 2);
  localparam int unsigned IdleCntWidth = $clog2(IdleCycles + 1);
  localparam int unsigned PendCntWidth = $clog2(PendDepth + 1);

  // Delay FIFO entry: the item and its stream
  typedef struct packed {
    logic       stream;  // StreamLookaside or StreamInline
    jice_item_t item;
  } dly_entry_t;

  // -----------------------------------------------------------------------------------------------
  // Clock gate of the AES and GHASH. gate_en_q is the enable of the current cycle's edge: a unit
  // in the gated domain may take an input only while it is set.
  // -----------------------------------------------------------------------------------------------
  logic                    gclk;
  logic                    gate_en_d;
  logic                    gate_en_q;
  logic [IdleCntWidth-1:0] idle_cnt_d;
  logic [IdleCntWidth-1:0] idle_cnt_q;
  logic                    active;

  jice_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (gate_en_q),
    .test_en_i(test_en_i),
    .clk_o    (gclk)
  );

  // -----------------------------------------------------------------------------------------------
  // AES input: an admissible inline item, then the lent slot, then a look-aside item; each item
  // needs its stream's credits and a delay FIFO entry
  // -----------------------------------------------------------------------------------------------
  logic         aes_in_ready;
  logic         aes_in_valid;
  logic         aes_in_active;
  jice_aes_op_t aes_in_op;
  logic         dly_in_ready;
  logic         la_cred_ok;
  logic         inl_cred_ok;
  logic         inl_ok;
  logic         inl_go;
  logic         hk_sel;
  logic         la_ok;
  logic         la_take;
  logic         inl_take;
  logic         hk_take;
  logic         aes_out_valid;
  logic [127:0] aes_out_block;
  logic         aes_out_lent;

  // in_ready_o of the AES comes from registers: the AES sees a valid only when it can take it
  assign inl_ok           = gate_en_q && dly_in_ready && inl_cred_ok;
  assign inl_go           = inl_ok && inl_item_valid_i;
  assign hk_sel           = gate_en_q && hk_aes_valid_i && !inl_go;
  assign la_ok            = gate_en_q && dly_in_ready && la_cred_ok && !hk_aes_valid_i && !inl_go;
  assign inl_item_ready_o = inl_ok && aes_in_ready;
  assign hk_aes_ready_o   = hk_sel && aes_in_ready;
  assign item_ready_o     = la_ok && aes_in_ready;
  assign inl_take         = inl_item_valid_i && inl_item_ready_o;
  assign hk_take          = hk_aes_valid_i && hk_aes_ready_o;
  assign la_take          = item_valid_i && item_ready_o;
  assign aes_in_valid     = inl_take || hk_take || la_take;

  always_comb begin : p_aes_in
    if (inl_go) begin
      aes_in_op     = inl_aes_op_i;
      aes_in_active = (inl_item_i.kind == ITEM_J0) || (inl_item_i.kind == ITEM_TEXT);
    end else if (hk_sel) begin
      aes_in_op.ctr      = hk_aes_i.blk;
      aes_in_op.key      = hk_aes_i.key;
      aes_in_op.key_size = hk_aes_i.key_size;
      aes_in_active      = 1'b1;
    end else begin
      aes_in_op     = aes_op_i;
      aes_in_active = (item_i.kind == ITEM_J0) || (item_i.kind == ITEM_TEXT);
    end
  end

  jice_aes #(
    .Cfg      (Cfg),
    .MetaWidth(1)
  ) u_aes (
    .clk_i      (gclk),
    .rst_ni     (rst_ni),
    .in_valid_i (aes_in_valid),
    .in_ready_o (aes_in_ready),
    .in_active_i(aes_in_active),
    .in_op_i    (aes_in_op),
    .in_meta_i  (hk_sel),
    .out_valid_o(aes_out_valid),
    .out_block_o(aes_out_block),
    .out_meta_o (aes_out_lent)
  );

  assign hk_aes_res_valid_o = aes_out_valid && aes_out_lent;
  assign hk_aes_res_o       = aes_out_block;

  // Delay FIFO: the item and its stream beside the AES, popped by the item's AES output
  logic       dly_out_valid;
  logic       dly_pop;
  dly_entry_t dly_in;
  dly_entry_t dly;

  assign dly_pop       = aes_out_valid && !aes_out_lent;
  assign dly_in.stream = inl_go ? 1'(StreamInline) : 1'(StreamLookaside);
  assign dly_in.item   = inl_go ? inl_item_i : item_i;

  jice_ram_fifo #(
    .T    (dly_entry_t),
    .Depth(DlyDepth)
  ) u_dly_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (inl_take || la_take),
    .in_ready_o (dly_in_ready),
    .in_data_i  (dly_in),
    .out_valid_o(dly_out_valid),
    .out_ready_i(dly_pop),
    .out_data_o (dly),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // -----------------------------------------------------------------------------------------------
  // AES output of an item: keystream XOR, masks and dispatch by stream
  // -----------------------------------------------------------------------------------------------
  logic [127:0]    text_mask;
  logic [127:0]    text_out;
  jice_oblk_t      oblk_in;
  logic            gh_push;
  jice_ghash_blk_t gh_in;
  logic            la_out;
  logic            inl_out;

  // Byte b of a block (bits [127-8b -: 8]) is valid for b < nbytes
  always_comb begin : p_text_mask
    for (int unsigned b = 0; b < BlockBytes; b++) begin
      text_mask[127-8*b-:8] = (BlkCntWidth'(b) < dly.item.nbytes) ? 8'hff : 8'h00;
    end
  end

  assign text_out = (dly.item.data ^ aes_out_block) & text_mask;

  always_comb begin : p_dispatch
    // A job with an error status (read error, no key) writes zero output blocks
    oblk_in.data   = (dly.item.status == ST_OK) ? jice_bswap128(text_out) : '0;
    oblk_in.nbytes = dly.item.nbytes;
    oblk_in.last   = dly.item.text_last;
    gh_push        = dly_pop && ((dly.item.kind == ITEM_AAD) || (dly.item.kind == ITEM_TEXT) ||
                                 (dly.item.kind == ITEM_LEN));
    // GHASH takes the ciphertext: the output when encrypting, the input when decrypting
    gh_in.data     = dly.item.data;
    if (dly.item.kind == ITEM_TEXT) begin
      gh_in.data = dly.item.dir ? (dly.item.data & text_mask) : text_out;
    end
    gh_in.first = dly.item.hash_first;
    gh_in.last  = dly.item.hash_last;
  end

  assign la_out  = dly_pop && (dly.stream == 1'(StreamLookaside));
  assign inl_out = dly_pop && (dly.stream == 1'(StreamInline));

  // -----------------------------------------------------------------------------------------------
  // Output sides of the two streams: credits, FIFOs, tag units
  // -----------------------------------------------------------------------------------------------
  logic [NumStreams-1:0] gh_hash_valid;
  logic [       127:0]   gh_hash;
  logic                  la_out_idle;
  logic                  inl_out_idle;

  jice_gcm_out #(
    .Cfg      (Cfg),
    .OblkDepth(OblkDepth),
    .JobDepth (JobDepth)
  ) u_la_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .adm_item_i  (item_i),
    .adm_ok_o    (la_cred_ok),
    .adm_take_i  (la_take),
    .aes_valid_i (la_out),
    .aes_item_i  (dly.item),
    .aes_block_i (aes_out_block),
    .aes_oblk_i  (oblk_in),
    .hash_valid_i(gh_hash_valid[StreamLookaside]),
    .hash_i      (gh_hash),
    .oblk_valid_o(oblk_valid_o),
    .oblk_ready_i(oblk_ready_i),
    .oblk_o      (oblk_o),
    .jres_valid_o(jres_valid_o),
    .jres_ready_i(jres_ready_i),
    .jres_o      (jres_o),
    .idle_o      (la_out_idle)
  );

  jice_gcm_out #(
    .Cfg      (Cfg),
    .OblkDepth(OblkDepth),
    .JobDepth (InlFrameDepth)
  ) u_inl_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .adm_item_i  (inl_item_i),
    .adm_ok_o    (inl_cred_ok),
    .adm_take_i  (inl_take),
    .aes_valid_i (inl_out),
    .aes_item_i  (dly.item),
    .aes_block_i (aes_out_block),
    .aes_oblk_i  (oblk_in),
    .hash_valid_i(gh_hash_valid[StreamInline]),
    .hash_i      (gh_hash),
    .oblk_valid_o(inl_oblk_valid_o),
    .oblk_ready_i(inl_oblk_ready_i),
    .oblk_o      (inl_oblk_o),
    .jres_valid_o(inl_res_valid_o),
    .jres_ready_i(inl_res_ready_i),
    .jres_o      (inl_res_o),
    .idle_o      (inl_out_idle)
  );

  // -----------------------------------------------------------------------------------------------
  // GHASH: look-aside pending FIFO, H powers of both streams, lent slots
  // -----------------------------------------------------------------------------------------------
  logic                    pend_in_ready;
  logic                    pend_out_valid;
  jice_ghash_blk_t         pend_out;
  logic [PendCntWidth-1:0] pend_count;
  logic [  NumStreams-1:0] gh_blk_valid;
  logic [  NumStreams-1:0] gh_blk_ready;
  jice_ghash_blk_t         gh_blk          [NumStreams];
  logic [  NumStreams-1:0] gh_hpow_valid;
  logic [  NumStreams-1:0] gh_hpow_ready;
  jice_hpow_t              gh_hpow         [NumStreams];

  jice_fifo #(
    .T    (jice_ghash_blk_t),
    .Depth(PendDepth)
  ) u_pend_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (gh_push && la_out),
    .in_ready_o (pend_in_ready),
    .in_data_i  (gh_in),
    .out_valid_o(pend_out_valid),
    .out_ready_i(gh_blk_ready[StreamLookaside]),
    .out_data_o (pend_out),
    .count_o    (pend_count)
  );

  // The inline stream has no pending FIFO: its blocks have priority at the multiplier, so GHASH
  // takes each one in the cycle it leaves the AES
  assign gh_blk_valid[StreamLookaside] = pend_out_valid;
  assign gh_blk[StreamLookaside]       = pend_out;
  assign gh_blk_valid[StreamInline]    = gh_push && inl_out;
  assign gh_blk[StreamInline]          = gh_in;

  jice_ram_fifo #(
    .T    (jice_hpow_t),
    .Depth(HpowDepth)
  ) u_hpow_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (hpow_valid_i),
    .in_ready_o (hpow_ready_o),
    .in_data_i  (hpow_i),
    .out_valid_o(gh_hpow_valid[StreamLookaside]),
    .out_ready_i(gh_hpow_ready[StreamLookaside]),
    .out_data_o (gh_hpow[StreamLookaside]),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_ram_fifo #(
    .T    (jice_hpow_t),
    .Depth(InlHpowDepth)
  ) u_inl_hpow_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (inl_hpow_valid_i),
    .in_ready_o (inl_hpow_ready_o),
    .in_data_i  (inl_hpow_i),
    .out_valid_o(gh_hpow_valid[StreamInline]),
    .out_ready_i(gh_hpow_ready[StreamInline]),
    .out_data_o (gh_hpow[StreamInline]),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lent GHASH slots: round robin between the IV hash and the H-power unit, then a spill
  // register so that the GHASH operand selection starts at a register
  logic [1:0]     lend_arb_valid;
  logic [1:0]     lend_arb_ready;
  jice_ghlend_t   lend_arb_data[2];
  logic           lend_arb_out_valid;
  logic           lend_arb_out_ready;
  jice_ghlend_t   lend_arb_out;
  logic           lend_arb_idx;
  jice_gcm_lend_t lend_spill_in;
  logic           lend_valid;
  logic           lend_ready;
  jice_gcm_lend_t lend;
  logic           lend_ok;
  logic           gh_lend_ready;

  assign lend_arb_valid   = {hk_mul_valid_i, ivh_valid_i};
  assign lend_arb_data[0] = ivh_i;
  assign lend_arb_data[1] = hk_mul_i;
  assign ivh_ready_o      = lend_arb_ready[0];
  assign hk_mul_ready_o   = lend_arb_ready[1];

  jice_rr_arb #(
    .N   (2),
    .T   (jice_ghlend_t),
    .Lock(1'b0)
  ) u_lend_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (lend_arb_valid),
    .in_ready_o (lend_arb_ready),
    .in_data_i  (lend_arb_data),
    .in_last_i  (2'b11),
    .out_valid_o(lend_arb_out_valid),
    .out_ready_i(lend_arb_out_ready),
    .out_data_o (lend_arb_out),
    .out_idx_o  (lend_arb_idx)
  );

  assign lend_spill_in.lend = lend_arb_out;
  assign lend_spill_in.id   = lend_arb_idx;

  jice_spill_reg #(
    .T(jice_gcm_lend_t)
  ) u_lend_spill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (lend_arb_out_valid),
    .in_ready_o (lend_arb_out_ready),
    .in_data_i  (lend_spill_in),
    .out_valid_o(lend_valid),
    .out_ready_i(lend_ready),
    .out_data_o (lend)
  );

  // A lent slot stops the look-aside stream at the multiplier for a cycle: offer it only while
  // the pending FIFO keeps room for the AES outputs that may arrive meanwhile (doc/core.rst). A
  // slot offered and kept waiting by inline blocks stays offered (the GHASH port holds valid);
  // those cycles add nothing to the bound, as each of them moves an inline block on.
  logic lend_hold_d;
  logic lend_hold_q;

  assign lend_ok     = gate_en_q && (lend_hold_q || (32'(pend_count) < LendLimit));
  assign lend_ready  = lend_ok && gh_lend_ready;
  assign lend_hold_d = lend_valid && lend_ok && !gh_lend_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_hold_q <= 1'b0;
    end else begin
      lend_hold_q <= lend_hold_d;
    end
  end

  logic         gh_res_valid;
  logic [127:0] gh_res;
  logic         gh_res_id;
  logic         gh_busy;

  jice_ghash #(
    .Cfg(Cfg)
  ) u_ghash (
    .clk_i           (gclk),
    .rst_ni          (rst_ni),
    .blk_valid_i     (gh_blk_valid),
    .blk_ready_o     (gh_blk_ready),
    .blk_i           (gh_blk),
    .hpow_valid_i    (gh_hpow_valid),
    .hpow_ready_o    (gh_hpow_ready),
    .hpow_i          (gh_hpow),
    .lend_valid_i    (lend_valid && lend_ok),
    .lend_ready_o    (gh_lend_ready),
    .lend_i          (lend.lend),
    .lend_id_i       (lend.id),
    .hash_valid_o    (gh_hash_valid),
    .hash_o          (gh_hash),
    .lend_res_valid_o(gh_res_valid),
    .lend_res_o      (gh_res),
    .lend_res_id_o   (gh_res_id),
    .busy_o          (gh_busy)
  );

  assign ivh_res_valid_o    = gh_res_valid && (gh_res_id == LendIdIvh);
  assign ivh_res_o          = gh_res;
  assign hk_mul_res_valid_o = gh_res_valid && (gh_res_id == LendIdMul);
  assign hk_mul_res_o       = gh_res;

  // -----------------------------------------------------------------------------------------------
  // Activity, clock gate enable and idle
  // -----------------------------------------------------------------------------------------------
  logic [AesCntWidth-1:0] aes_cnt_d;  // AES slots in flight
  logic [AesCntWidth-1:0] aes_cnt_q;
  logic                   idle_d;
  logic                   idle_q;

  always_comb begin : p_aes_count
    aes_cnt_d = aes_cnt_q;
    if (aes_in_valid && !aes_out_valid) begin
      aes_cnt_d = aes_cnt_q + 1'b1;
    end else if (aes_out_valid && !aes_in_valid) begin
      aes_cnt_d = aes_cnt_q - 1'b1;
    end
  end

  // GHASH is busy until its last result register has cleared, and while a look-ahead holds a
  // complete hash; a look-ahead holding only an open hash keeps its blocks with the clock off
  assign active = item_valid_i || inl_item_valid_i || inl_busy_i || hk_aes_valid_i || lend_valid ||
                  (aes_cnt_q != '0) || pend_out_valid || gh_busy;

  always_comb begin : p_gate
    idle_cnt_d = idle_cnt_q;
    if (active) begin
      idle_cnt_d = '0;
    end else if (idle_cnt_q != IdleCntWidth'(IdleCycles)) begin
      idle_cnt_d = idle_cnt_q + 1'b1;
    end
    gate_en_d = active || (idle_cnt_q != IdleCntWidth'(IdleCycles));
  end

  assign idle_d = !active && !ivh_valid_i && !hk_mul_valid_i && !lend_arb_out_valid &&
                  la_out_idle && inl_out_idle && !gh_hpow_valid[StreamLookaside] &&
                  !gh_hpow_valid[StreamInline];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aes_cnt_q  <= '0;
      idle_cnt_q <= '0;
      gate_en_q  <= 1'b1;
      idle_q     <= 1'b0;
    end else begin
      aes_cnt_q  <= aes_cnt_d;
      idle_cnt_q <= idle_cnt_d;
      gate_en_q  <= gate_en_d;
      idle_q     <= idle_d;
    end
  end

  assign idle_o = idle_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  // Input handshakes
  `JICE_ASSERT(ItemStable_A, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i)
                             && $stable(aes_op_i))
  `JICE_ASSERT(InlItemStable_A,
               inl_item_valid_i && !inl_item_ready_o |=> inl_item_valid_i && $stable(inl_item_i)
               && $stable(inl_aes_op_i))
  `JICE_ASSERT(HpowStable_A, hpow_valid_i && !hpow_ready_o |=> hpow_valid_i && $stable(hpow_i))
  `JICE_ASSERT(InlHpowStable_A,
               inl_hpow_valid_i && !inl_hpow_ready_o |=> inl_hpow_valid_i && $stable(inl_hpow_i))
  `JICE_ASSERT(IvhStable_A, ivh_valid_i && !ivh_ready_o |=> ivh_valid_i && $stable(ivh_i))
  `JICE_ASSERT(HkAesStable_A, hk_aes_valid_i && !hk_aes_ready_o |=> hk_aes_valid_i && $stable
                              (hk_aes_i))
  `JICE_ASSERT(HkMulStable_A, hk_mul_valid_i && !hk_mul_ready_o |=> hk_mul_valid_i && $stable
                              (hk_mul_i))
  // Inline contract: every frame has J0, a hash and a 16-byte tag (no END item)
  `JICE_ASSERT(InlKind_A,
               inl_item_valid_i |-> (inl_item_i.kind != ITEM_END) && (inl_item_i.tag_len == 5'd16))
  // AES input priority: one source per cycle; an admissible inline item is never passed over
  `JICE_ASSERT_ONEHOT0(AesInOne_A, {inl_take, hk_take, la_take})
  `JICE_ASSERT(InlFirst_A, inl_item_valid_i && inl_ok && aes_in_ready |-> inl_take)
  `JICE_ASSERT(LaAfterInl_A, la_take || hk_take |-> !(inl_item_valid_i && inl_ok))
  // FIFOs written behind the AES: the delay FIFO head is the item leaving the AES, the pending
  // FIFO has room (lent-slot grant), GHASH takes an inline block in the cycle it arrives
  `JICE_ASSERT(DlyHead_A, dly_pop |-> dly_out_valid)
  `JICE_ASSERT(PendRoom_A, gh_push && la_out |-> pend_in_ready)
  `JICE_ASSERT(InlGhashTake_A, gh_blk_valid[StreamInline] |-> gh_blk_ready[StreamInline])
  // The gated units run only with the gate open
  `JICE_ASSERT(GateAesIn_A, aes_in_valid |-> gate_en_q)
  `JICE_ASSERT(GateAesOut_A, aes_out_valid |-> gate_en_q)
  logic gh_slot;  // GHASH takes a look-aside block or a lent slot, or returns a result
  assign gh_slot = (pend_out_valid && gh_blk_ready[StreamLookaside]) ||
                   (lend_valid && lend_ready) || (|gh_hash_valid) || gh_res_valid;
  `JICE_ASSERT(GateGhash_A, gh_slot |-> gate_en_q)
  `JICE_ASSERT(AesCount_A,
               (aes_cnt_q <= AesCntWidth'(AesInFlight)) && !(aes_out_valid && (aes_cnt_q == '0)))

  // Sender contract, per stream: the H powers of a hash are pushed no later than its first item,
  // so a first block reaching GHASH finds a set pushed for it
  for (genvar s = 0; s < NumStreams; s++) begin : g_hpow_check
    localparam int unsigned AheadWidth = 8;
    logic                  hpow_push;
    logic                  first_arrive;
    logic [AheadWidth-1:0] ahead_d;  // H-power sets pushed minus first blocks arrived
    logic [AheadWidth-1:0] ahead_q;
    if (s == StreamInline) begin : g_inl
      assign hpow_push    = inl_hpow_valid_i && inl_hpow_ready_o;
      assign first_arrive = gh_blk_valid[s] && gh_blk[s].first;
    end else begin : g_la
      assign hpow_push    = hpow_valid_i && hpow_ready_o;
      assign first_arrive = gh_push && la_out && gh_in.first;
    end
    always_comb begin : p_ahead
      ahead_d = ahead_q;
      if (hpow_push && !first_arrive) begin
        ahead_d = ahead_q + 1'b1;
      end else if (first_arrive && !hpow_push) begin
        ahead_d = ahead_q - 1'b1;
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ahead_q <= '0;
      end else begin
        ahead_q <= ahead_d;
      end
    end
    `JICE_ASSERT(HpowBeforeFirst_A, first_arrive |-> (ahead_q != '0) || hpow_push)
  end
`endif

endmodule : jice_gcm_core
