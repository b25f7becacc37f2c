// Crypto core: AES pipeline, delay FIFO, keystream XOR, GHASH and tag unit of Jerez-ICE.
//
// Each admitted item enters the AES (counter block and key; cipher enabled for J0 and TEXT only)
// and the delay FIFO on the same cycle; each AES output pops one delay entry. TEXT: output =
// data XOR keystream, bytes past nbytes zeroed (all zero for an error status), to the output
// FIFO (bus order) and, as ciphertext, to GHASH; AAD and LEN: data to GHASH; J0: keystream to
// the tag unit; job_last items: job info to the tag unit (ITEM_TAG data = expected tag).
// The AES has no stall: an item is admitted only with a credit for every FIFO entry it will
// write (output blocks, E(K,J0), job info, hash). The GHASH pending FIFO needs no credit: GHASH
// takes a block in every cycle no lent slot takes, and a lent slot is granted only with room.
// Lent slots: hk_aes has priority at the AES input (AES meta bit 1, result on hk_aes_res);
// ivh (id 0) and hk_mul (id 1) share the GHASH lend port through a round-robin arbiter.
// The AES and GHASH clock is gated after IdleCycles quiet cycles; an input reopens it and waits
// one cycle (ready low) while the gate opens.
// Latency (AES latency LA, GHASH latency L): item in -> output block LA + 1; last LEN item in ->
// job result LA + L + 4 (doc/core.rst). One item per cycle.
// Handshakes: valid/ready on every input and on oblk and jres; lent results are pulses.
module jice_gcm_core
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_gcm_core_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,           // forces the clock gate open
  // items from the formatter
  input  logic          item_valid_i,
  output logic          item_ready_o,
  input  jice_item_t    item_i,
  input  jice_aes_op_t  aes_op_i,
  // H powers, one per data hash, pushed no later than the hash's first item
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
  // output blocks to the write DMA
  output logic          oblk_valid_o,
  input  logic          oblk_ready_i,
  output jice_oblk_t    oblk_o,
  // job results to the write DMA
  output logic          jres_valid_o,
  input  logic          jres_ready_i,
  output jice_jres_t    jres_o,
  // no item, lent operation or result in flight
  output logic          idle_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(AesLatency_A, !AesUnrolled || (AesLatency >= 4),
                      "the delay FIFO output needs an AES latency of at least 4 cycles")
  `JICE_STATIC_ASSERT(PendDepth_A, PendDepth >= 2, "the pending FIFO needs two entries")

  localparam int unsigned AesCntWidth = $clog2(AesInFlight + 2);
  localparam int unsigned DrainWidth = $clog2(GhashMulStages + 3);
  localparam int unsigned IdleCntWidth = $clog2(IdleCycles + 1);
  localparam int unsigned PendCntWidth = $clog2(PendDepth + 1);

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
  // Credits of the FIFOs written behind the AES
  // -----------------------------------------------------------------------------------------------
  logic oblk_cred_avail;
  logic oblk_cred_full;
  logic ekj0_cred_avail;
  logic ekj0_cred_full;
  logic info_cred_avail;
  logic info_cred_full;
  logic hash_cred_avail;
  logic hash_cred_full;
  logic item_take;
  logic need_oblk;
  logic need_ekj0;
  logic need_info;
  logic need_hash;
  logic oblk_pop;
  logic ekj0_pop;
  logic info_pop;
  logic hash_pop;

  assign need_oblk = (item_i.kind == ITEM_TEXT);
  assign need_ekj0 = (item_i.kind == ITEM_J0);
  assign need_info = item_i.job_last;
  assign need_hash = item_i.hash_last;

  jice_gcm_credit #(
    .Depth(OblkDepth)
  ) u_oblk_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (item_take && need_oblk),
    .give_i (oblk_pop),
    .avail_o(oblk_cred_avail),
    .full_o (oblk_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_ekj0_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (item_take && need_ekj0),
    .give_i (ekj0_pop),
    .avail_o(ekj0_cred_avail),
    .full_o (ekj0_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_info_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (item_take && need_info),
    .give_i (info_pop),
    .avail_o(info_cred_avail),
    .full_o (info_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_hash_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (item_take && need_hash),
    .give_i (hash_pop),
    .avail_o(hash_cred_avail),
    .full_o (hash_cred_full)
  );

  // -----------------------------------------------------------------------------------------------
  // AES input: the lent slot first, then an item with its credits and a delay FIFO entry
  // -----------------------------------------------------------------------------------------------
  logic         aes_in_ready;
  logic         aes_in_valid;
  logic         aes_in_active;
  jice_aes_op_t aes_in_op;
  logic         hk_sel;
  logic         item_ok;
  logic         credits_ok;
  logic         dly_in_ready;
  logic         aes_out_valid;
  logic [127:0] aes_out_block;
  logic         aes_out_lent;

  assign credits_ok = (!need_oblk || oblk_cred_avail) && (!need_ekj0 || ekj0_cred_avail) &&
                      (!need_info || info_cred_avail) && (!need_hash || hash_cred_avail);
  assign hk_sel     = gate_en_q && hk_aes_valid_i;
  assign item_ok    = gate_en_q && !hk_aes_valid_i && dly_in_ready && credits_ok;

  // in_ready_o of the AES comes from registers: the AES sees a valid only when it can take it
  assign hk_aes_ready_o = hk_sel && aes_in_ready;
  assign item_ready_o   = item_ok && aes_in_ready;
  assign item_take      = item_valid_i && item_ready_o;
  assign aes_in_valid   = hk_aes_ready_o || item_take;

  always_comb begin : p_aes_in
    if (hk_sel) begin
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
    .Unrolled (AesUnrolled),
    .KeySizes (AesKeySizes),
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

  // Delay FIFO: the item fields beside the AES, popped by the item's AES output
  logic       dly_out_valid;
  logic       dly_pop;
  jice_item_t dly_item;

  assign dly_pop = aes_out_valid && !aes_out_lent;

  jice_gcm_ram_fifo #(
    .T    (jice_item_t),
    .Depth(DlyDepth)
  ) u_dly_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (item_take),
    .in_ready_o (dly_in_ready),
    .in_data_i  (item_i),
    .out_valid_o(dly_out_valid),
    .out_ready_i(dly_pop),
    .out_data_o (dly_item),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // -----------------------------------------------------------------------------------------------
  // AES output of an item: keystream XOR, masks and dispatch to the FIFOs
  // -----------------------------------------------------------------------------------------------
  logic [127:0]   text_mask;
  logic [127:0]   text_out;
  logic           oblk_push;
  jice_oblk_t     oblk_in;
  logic           pend_push;
  jice_gcm_pend_t pend_in;
  logic           ekj0_push;
  logic           info_push;

  // Byte b of a block (bits [127-8b -: 8]) is valid for b < nbytes
  always_comb begin : p_text_mask
    for (int unsigned b = 0; b < BlockBytes; b++) begin
      text_mask[127-8*b-:8] = (BlkCntWidth'(b) < dly_item.nbytes) ? 8'hff : 8'h00;
    end
  end

  assign text_out = (dly_item.data ^ aes_out_block) & text_mask;

  always_comb begin : p_dispatch
    oblk_push      = dly_pop && (dly_item.kind == ITEM_TEXT);
    // A job with an error status (read error, no key) writes zero output blocks
    oblk_in.data   = (dly_item.status == ST_OK) ? jice_bswap128(text_out) : '0;
    oblk_in.nbytes = dly_item.nbytes;
    oblk_in.last   = dly_item.text_last;
    pend_push      = dly_pop && ((dly_item.kind == ITEM_AAD) || (dly_item.kind == ITEM_TEXT) ||
                                 (dly_item.kind == ITEM_LEN));
    // GHASH takes the ciphertext: the output when encrypting, the input when decrypting
    pend_in.blk    = dly_item.data;
    if (dly_item.kind == ITEM_TEXT) begin
      pend_in.blk = dly_item.dir ? (dly_item.data & text_mask) : text_out;
    end
    pend_in.pow    = dly_item.pow;
    pend_in.first  = dly_item.hash_first;
    pend_in.last   = dly_item.hash_last;
    ekj0_push      = dly_pop && (dly_item.kind == ITEM_J0);
    info_push      = dly_pop && dly_item.job_last;
  end

  // Output blocks
  logic oblk_in_ready;

  jice_gcm_ram_fifo #(
    .T    (jice_oblk_t),
    .Depth(OblkDepth)
  ) u_oblk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (oblk_push),
    .in_ready_o (oblk_in_ready),
    .in_data_i  (oblk_in),
    .out_valid_o(oblk_valid_o),
    .out_ready_i(oblk_ready_i),
    .out_data_o (oblk_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign oblk_pop = oblk_valid_o && oblk_ready_i;

  // -----------------------------------------------------------------------------------------------
  // GHASH: pending FIFO, H powers, lent slots
  // -----------------------------------------------------------------------------------------------
  logic                    pend_in_ready;
  logic                    pend_out_valid;
  logic                    pend_out_ready;
  jice_gcm_pend_t          pend_out;
  logic [PendCntWidth-1:0] pend_count;
  logic                    hpow_out_valid;
  logic                    hpow_out_ready;
  jice_hpow_t              hpow_out;

  jice_fifo #(
    .T    (jice_gcm_pend_t),
    .Depth(PendDepth)
  ) u_pend_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pend_push),
    .in_ready_o (pend_in_ready),
    .in_data_i  (pend_in),
    .out_valid_o(pend_out_valid),
    .out_ready_i(pend_out_ready),
    .out_data_o (pend_out),
    .count_o    (pend_count)
  );

  jice_fifo #(
    .T    (jice_hpow_t),
    .Depth(HpowDepth)
  ) u_hpow_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hpow_valid_i),
    .in_ready_o (hpow_ready_o),
    .in_data_i  (hpow_i),
    .out_valid_o(hpow_out_valid),
    .out_ready_i(hpow_out_ready),
    .out_data_o (hpow_out),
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

  // A lent slot stops the pending FIFO for a cycle: grant it only if the FIFO keeps room for the
  // AES output of that cycle (at most one entry), so the FIFO never overflows
  assign lend_ok    = gate_en_q && (32'(pend_count) < PendDepth - 1);
  assign lend_ready = lend_ok && gh_lend_ready;

  logic         gh_blk_ready;
  logic         gh_hash_valid;
  logic [127:0] gh_hash;
  logic         gh_res_valid;
  logic [127:0] gh_res;
  logic         gh_res_id;

  assign pend_out_ready = gh_blk_ready;

  jice_ghash #(
    .Lanes    (GhashLanes),
    .MulStages(GhashMulStages)
  ) u_ghash (
    .clk_i           (gclk),
    .rst_ni          (rst_ni),
    .blk_valid_i     (pend_out_valid),
    .blk_ready_o     (gh_blk_ready),
    .blk_i           (pend_out.blk),
    .blk_pow_i       (pend_out.pow),
    .blk_first_i     (pend_out.first),
    .blk_last_i      (pend_out.last),
    .hpow_valid_i    (hpow_out_valid),
    .hpow_ready_o    (hpow_out_ready),
    .hpow_i          (hpow_out),
    .lend_valid_i    (lend_valid && lend_ok),
    .lend_ready_o    (gh_lend_ready),
    .lend_i          (lend.lend),
    .lend_id_i       (lend.id),
    .hash_valid_o    (gh_hash_valid),
    .hash_o          (gh_hash),
    .lend_res_valid_o(gh_res_valid),
    .lend_res_o      (gh_res),
    .lend_res_id_o   (gh_res_id)
  );

  assign ivh_res_valid_o    = gh_res_valid && (gh_res_id == LendIdIvh);
  assign ivh_res_o          = gh_res;
  assign hk_mul_res_valid_o = gh_res_valid && (gh_res_id == LendIdMul);
  assign hk_mul_res_o       = gh_res;

  // -----------------------------------------------------------------------------------------------
  // Tag unit and its FIFOs
  // -----------------------------------------------------------------------------------------------
  logic         ekj0_in_ready;
  logic         ekj0_valid;
  logic         ekj0_ready;
  logic [127:0] ekj0;
  logic         info_in_ready;
  logic         info_valid;
  logic         info_ready;
  jice_item_t   info;
  logic         hash_in_ready;
  logic         hash_valid;
  logic         hash_ready;
  logic [127:0] hash;

  jice_fifo #(
    .T    (logic [127:0]),
    .Depth(JobDepth)
  ) u_ekj0_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ekj0_push),
    .in_ready_o (ekj0_in_ready),
    .in_data_i  (aes_out_block),
    .out_valid_o(ekj0_valid),
    .out_ready_i(ekj0_ready),
    .out_data_o (ekj0),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fifo #(
    .T    (jice_item_t),
    .Depth(JobDepth)
  ) u_info_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (info_push),
    .in_ready_o (info_in_ready),
    .in_data_i  (dly_item),
    .out_valid_o(info_valid),
    .out_ready_i(info_ready),
    .out_data_o (info),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fifo #(
    .T    (logic [127:0]),
    .Depth(JobDepth)
  ) u_hash_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (gh_hash_valid),
    .in_ready_o (hash_in_ready),
    .in_data_i  (gh_hash),
    .out_valid_o(hash_valid),
    .out_ready_i(hash_ready),
    .out_data_o (hash),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ekj0_pop = ekj0_valid && ekj0_ready;
  assign info_pop = info_valid && info_ready;
  assign hash_pop = hash_valid && hash_ready;

  jice_tag u_tag (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ekj0_valid_i(ekj0_valid),
    .ekj0_ready_o(ekj0_ready),
    .ekj0_i      (ekj0),
    .hash_valid_i(hash_valid),
    .hash_ready_o(hash_ready),
    .hash_i      (hash),
    .info_valid_i(info_valid),
    .info_ready_o(info_ready),
    .info_i      (info),
    .jres_valid_o(jres_valid_o),
    .jres_ready_i(jres_ready_i),
    .jres_o      (jres_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Activity, clock gate enable and idle
  // -----------------------------------------------------------------------------------------------
  logic [AesCntWidth-1:0] aes_cnt_d;  // AES slots in flight
  logic [AesCntWidth-1:0] aes_cnt_q;
  logic [DrainWidth-1:0]  drain_d;  // cycles until the GHASH pipeline is empty
  logic [DrainWidth-1:0]  drain_q;
  logic                   gh_slot;
  logic                   idle_d;
  logic                   idle_q;

  assign gh_slot = (pend_out_valid && gh_blk_ready) || (lend_valid && lend_ready);

  always_comb begin : p_aes_count
    aes_cnt_d = aes_cnt_q;
    if (aes_in_valid && !aes_out_valid) begin
      aes_cnt_d = aes_cnt_q + 1'b1;
    end else if (aes_out_valid && !aes_in_valid) begin
      aes_cnt_d = aes_cnt_q - 1'b1;
    end
  end

  // A GHASH slot leaves its result register GhashMulStages + 1 cycles later; the gate stays
  // open one more cycle so that the result valid clears
  always_comb begin : p_drain
    drain_d = drain_q;
    if (gh_slot) begin
      drain_d = DrainWidth'(GhashMulStages + 2);
    end else if (drain_q != '0) begin
      drain_d = drain_q - 1'b1;
    end
  end

  assign active = item_valid_i || hk_aes_valid_i || lend_valid || (aes_cnt_q != '0) ||
                  pend_out_valid || (drain_q != '0);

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
                  oblk_cred_full && ekj0_cred_full && info_cred_full && hash_cred_full &&
                  !hpow_out_valid && !jres_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aes_cnt_q  <= '0;
      drain_q    <= '0;
      idle_cnt_q <= '0;
      gate_en_q  <= 1'b1;
      idle_q     <= 1'b0;
    end else begin
      aes_cnt_q  <= aes_cnt_d;
      drain_q    <= drain_d;
      idle_cnt_q <= idle_cnt_d;
      gate_en_q  <= gate_en_d;
      idle_q     <= idle_d;
    end
  end

  assign idle_o = idle_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  // Input handshakes
  `JICE_ASSERT(ItemStable_A, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i)
                             && $stable(aes_op_i))
  `JICE_ASSERT(HpowStable_A, hpow_valid_i && !hpow_ready_o |=> hpow_valid_i && $stable(hpow_i))
  `JICE_ASSERT(IvhStable_A, ivh_valid_i && !ivh_ready_o |=> ivh_valid_i && $stable(ivh_i))
  `JICE_ASSERT(HkAesStable_A, hk_aes_valid_i && !hk_aes_ready_o |=> hk_aes_valid_i && $stable
                              (hk_aes_i))
  `JICE_ASSERT(HkMulStable_A, hk_mul_valid_i && !hk_mul_ready_o |=> hk_mul_valid_i && $stable
                              (hk_mul_i))
  `JICE_ASSERT(OblkStable_A, oblk_valid_o && !oblk_ready_i |=> oblk_valid_o && $stable(oblk_o))
  `JICE_ASSERT(JresStable_A, jres_valid_o && !jres_ready_i |=> jres_valid_o && $stable(jres_o))
  // Every FIFO written behind the AES has room (credits, lent-slot grant)
  `JICE_ASSERT(DlyHead_A, dly_pop |-> dly_out_valid)
  `JICE_ASSERT(OblkRoom_A, oblk_push |-> oblk_in_ready)
  `JICE_ASSERT(PendRoom_A, pend_push |-> pend_in_ready)
  `JICE_ASSERT(Ekj0Room_A, ekj0_push |-> ekj0_in_ready)
  `JICE_ASSERT(InfoRoom_A, info_push |-> info_in_ready)
  `JICE_ASSERT(HashRoom_A, gh_hash_valid |-> hash_in_ready)
  // Formatter contract: the H powers of a hash are pushed before its first item
  `JICE_ASSERT(HpowReady_A, pend_out_valid && pend_out.first |-> hpow_out_valid)
  // The gated units run only with the gate open
  `JICE_ASSERT(GateAesIn_A, aes_in_valid |-> gate_en_q)
  `JICE_ASSERT(GateAesOut_A, aes_out_valid |-> gate_en_q)
  `JICE_ASSERT(GateGhash_A, gh_slot || gh_hash_valid || gh_res_valid |-> gate_en_q)
  `JICE_ASSERT(AesCount_A,
               (aes_cnt_q <= AesCntWidth'(AesInFlight)) && !(aes_out_valid && (aes_cnt_q == '0)))

endmodule : jice_gcm_core
