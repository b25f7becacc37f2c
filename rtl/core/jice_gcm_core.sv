// Crypto core: AES pipeline, delay FIFO, keystream XOR, GHASH and the output sides of the
// look-aside and inline item streams of Jerez-ICE.
//
// AES input (jice_gcm_admit), one item per cycle by priority: an inline slot (if its credits
// allow), the lent hkey_aes slot, a look-aside item. Each item enters the AES (counter block and
// key; cipher enabled for J0 and TEXT only) and the delay FIFO with its stream; each AES output
// pops one delay entry. An inline slot is an AAD, TEXT or LEN item; a frame's first hash item
// carries the frame's J0 in the same slot (inl_item_j0_i), and a validated frame's LEN its
// expected ICV (inl_icv_i), so a frame costs the core its GHASH blocks. TEXT: out = data XOR
// keystream, bytes past nbytes zeroed (all zero for an error status), to the stream's output
// FIFO (bus order) and, as ciphertext, to GHASH; AAD and LEN: data to GHASH; J0: keystream to the
// stream's tag unit; job_last items: job info to it (inline: at admission).
// Credits per stream (jice_gcm_out). Look-aside GHASH blocks wait in the pending FIFO; inline
// blocks go straight to GHASH, which gives them priority. The H powers of each hash wait in a
// table (jice_gcm_hpow: by job tag, or in frame order) until its first block issues. Lent GHASH
// slots: jice_gcm_lend. The AES and GHASH clock is gated after IdleCycles quiet cycles; an
// input, inl_busy_i or hkey_aes_soon_i reopens it. key_purge_i clears the idle key and H registers.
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
  import jice_cmac_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          test_en_i,           // forces the clock gates open
  input  logic          key_purge_i,         // end of a zeroize or install: clear idle key and H
  // look-aside items from the formatter
  input  logic          item_valid_i,
  output logic          item_ready_o,
  input  jice_item_t    item_i,
  input  jice_aes_op_t  aes_op_i,
  // look-aside H powers, one set per normal job, no later than the job's first hash item
  input  logic          hpow_valid_i,
  output logic          hpow_ready_o,
  input  logic [JobTagWidth-1:0] hpow_job_i,  // job tag of the set
  input  jice_hpow_t    hpow_i,
  // formatter IV hash (lent GHASH slots) and its result
  input  logic          iv_hash_valid_i,
  output logic          iv_hash_ready_o,
  input  jice_ghlend_t  iv_hash_i,
  output logic          iv_hash_res_valid_o,
  output logic [127:0]  iv_hash_res_o,
  // H-power unit: lent AES slot and result
  input  logic          hkey_aes_valid_i,
  output logic          hkey_aes_ready_o,
  input  jice_aeslend_t hkey_aes_i,
  output logic          hkey_aes_res_valid_o,
  output logic [127:0]  hkey_aes_res_o,
  // the context store took an install: its lent AES request follows in the next cycle, so the
  // clock gate opens in time for it
  input  logic          hkey_aes_soon_i,
  // H-power unit: lent GHASH raw product and result
  input  logic          hkey_mul_valid_i,
  output logic          hkey_mul_ready_o,
  input  jice_ghlend_t  hkey_mul_i,
  output logic          hkey_mul_res_valid_o,
  output logic [127:0]  hkey_mul_res_o,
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
  input  logic          inl_item_j0_i,       // the slot also carries the frame's J0 (AES operand)
  input  logic [127:0]  inl_icv_i,           // validated frame's LEN: expected ICV, block order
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
  // a lent GHASH slot needs a cycle without an inline block: the inline port leaves a free AES
  // input cycle before each protected frame while it is high (inl_port_gaps; from registers)
  output logic          inl_gap_req_o,
  // look-aside minimum share: after la_share_i inline slots with a look-aside item waiting, the
  // next inline J0 slot waits one cycle for it (0: strict inline priority)
  input  logic [7:0]    la_share_i,
  // no item, lent operation or result in flight
  output logic          idle_o
);

  // -----------------------------------------------------------------------------------------------
  // Depths from the configuration (crypto core document, section "Credits and FIFO depths"):
  // every buffer that an AES output writes without a stall has at least as many entries as the
  // credit loop of its producer is long, so that the credits never stop a sustained stream.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned Lanes = Cfg.GhashLanes;
  localparam int unsigned MulStages = Cfg.GhashMulStages;
  localparam int unsigned AesLatency = jice_aes_latency(Cfg.AesUnrolled, Cfg.AesKeySizes);
  localparam int unsigned AesInFlight = jice_aes_max_in_flight(Cfg.AesUnrolled, Cfg.AesKeySizes);
  // Delay FIFO: one entry per block the AES holds, plus the entry that is pushed while the oldest
  // leaves (its count is registered), so it never refuses an admitted item
  localparam int unsigned DlyDepth = AesInFlight + 1;
  // Output blocks (each stream): a credit is out from admission to the pop of its block, the AES
  // blocks in flight plus the cycles of the push and of the return
  localparam int unsigned OblkDepth = AesInFlight + 2;
  // Look-aside tag-unit entries (E(K,J0) and hash) and job infos: one per job tag
  localparam int unsigned JobDepth = Cfg.MaxJobs;
  // Inline tag-unit entries and job infos: the frames of MinFrameItems items that enter while a
  // frame holds its entry credit (its items, the AES, the look-ahead, the multiplier, the tag)
  localparam int unsigned InlFrameLoop = (AesInFlight + Lanes + MulStages + 2 +
                                          2 * MinFrameItems - 1) / MinFrameItems;
  // Inline H-power sets: the frames that enter while one frame's set waits, from its push (up to
  // two cycles before its J0) to its first block leaving the look-ahead, plus one
  localparam int unsigned InlHpowLoop = (AesInFlight + Lanes + 3 + MinFrameItems - 1) /
                                        MinFrameItems + 1;
  // With the unrolled AES (first-beat latency bound) at least one of each per frame the inline
  // port holds (inl_max_frames): shorter frames than MinFrameItems items then never wait for an
  // entry or a set; with the iterative AES a wait only slows a stream stored and forwarded
  localparam int unsigned InlFrames = inl_max_frames(Cfg);
  localparam int unsigned InlFrameDepth = (Cfg.AesUnrolled && (InlFrames > InlFrameLoop)) ?
                                          InlFrames : InlFrameLoop;
  localparam int unsigned InlHpowSlots = (Cfg.AesUnrolled && (InlFrames > InlHpowLoop)) ?
                                         InlFrames : InlHpowLoop;
  // GHASH pending FIFO (look-aside): a lent slot is granted while it holds fewer than
  // LendBurst + 1 blocks; the inline stream's drain after its last block adds at most q - 1
  localparam int unsigned PendDepth = LendBurst + 1 + Lanes;
  localparam int unsigned LendLimit = PendDepth - Lanes;
  // Look-aside first blocks between the AES output and their issue: the pending FIFO and the
  // look-ahead
  localparam int unsigned FirstTagDepth = PendDepth + Lanes;

  `JICE_STATIC_ASSERT(AesLatency_A, !Cfg.AesUnrolled || (AesLatency >= 4),
                      "the delay FIFO output needs an AES latency of at least 4 cycles")
  `JICE_STATIC_ASSERT(LanesRange_A, (Lanes >= 1) && (Lanes <= MaxLanes),
                      "Cfg.GhashLanes must be 1..8")
  `JICE_STATIC_ASSERT(PendDepth_A, LendLimit >= 2,
                      "LendBurst must be at least 1 (pending FIFO room for a lent slot)")
  `JICE_STATIC_ASSERT(MaxJobsRange_A, Cfg.MaxJobs >= 2,
                      "Cfg.MaxJobs must be at least 2 (job tag table and FIFO depth)")
  `JICE_STATIC_ASSERT(
    InlDepth_A, (InlFrameDepth >= 2) && (InlHpowSlots >= 2),
    "MinFrameItems too large for Cfg.GhashLanes: inline buffers below two entries")

  // Cycles of an install's H-power products after its lent AES slot enters: the q - 1 products
  // in ceil(log2 q) rounds of L + 2 cycles, plus q
  localparam int unsigned LendSoonCycles = $clog2(Lanes) * (MulStages + 2) + Lanes;
  localparam int unsigned LendSoonWidth = $clog2(LendSoonCycles + 1);

  localparam int unsigned AesCntWidth = $clog2(AesInFlight + 2);
  localparam int unsigned IdleCntWidth = $clog2(IdleCycles + 1);
  localparam int unsigned PendCntWidth = $clog2(PendDepth + 1);

  // Delay FIFO entry: the item, its stream and whether the slot's AES output is E(K, J0)
  typedef struct packed {
    logic       stream;  // StreamLookaside or StreamInline
    logic       j0;
    jice_item_t item;
  } dly_entry_t;

  // -----------------------------------------------------------------------------------------------
  // Clock gate of the AES and GHASH. gate_en_q is the enable of the current cycle's edge: a unit
  // in the gated domain may take an input only while it is set. A key purge opens the edge of its
  // cycle too (key_purge_i comes from a register of the context store), so that the gated units
  // clear their idle registers even while the core sleeps.
  // -----------------------------------------------------------------------------------------------
  logic                    gclk;
  logic                    gate_en_d;
  logic                    gate_en_q;
  logic [IdleCntWidth-1:0] idle_cnt_d;
  logic [IdleCntWidth-1:0] idle_cnt_q;
  logic                    active;

  jice_clk_gate u_clk_gate (
    .clk_i    (clk_i),
    .en_i     (gate_en_q || key_purge_i),
    .test_en_i(test_en_i),
    .clk_o    (gclk)
  );

  // -----------------------------------------------------------------------------------------------
  // AES input and the AES
  // -----------------------------------------------------------------------------------------------
  logic         aes_in_ready;
  logic         aes_in_valid;
  logic         aes_in_active;
  logic         aes_in_lent;
  jice_aes_op_t aes_in_op;
  logic         la_cred_ok;
  logic         inl_cred_ok;
  logic         la_take;
  logic         inl_take;
  logic         dly_push;
  dly_entry_t   dly_in;
  logic         aes_out_valid;
  logic [127:0] aes_out_block;
  logic         aes_out_lent;
  logic         lend_wait_q;
  logic         lend_hold;  // hold the next inline J0 slot once: a lent GHASH slot waits or is due
  logic         la_hash_wait;  // a look-aside hash whose last item has entered has no result yet

  // -----------------------------------------------------------------------------------------------
  // CMAC (CMAC chaining unit document, "Data flow in the crypto core"): an ITEM_CMAC item goes to
  // the chaining unit; one with hash_first or job_last also enters the AES admission as an
  // inactive look-aside marker in the same cycle (its tag-unit entry and its job info, in job
  // order). The formatter's item is taken only when both sides take it.
  // -----------------------------------------------------------------------------------------------
  logic            cmac_item;      // the formatter's item is a CMAC block
  logic            cmac_marker;    // ... that also needs a marker
  logic            cmac_in_valid;
  logic            cmac_in_ready;
  logic            adm_item_valid;
  logic            adm_item_ready;
  logic            adm_la_hold;
  logic            chain_valid;
  logic            chain_ready;
  jice_aes_op_t    chain_op;
  jice_cmac_meta_t chain_meta;
  logic            aes_in_chain;
  logic            aes_out_chain;
  jice_cmac_meta_t aes_out_cmac;
  logic            cmac_mac_valid;
  logic [JobTagWidth-1:0] cmac_mac_job;
  logic [127:0]    cmac_mac;
  logic            cmac_busy;

  assign cmac_item      = (item_i.kind == ITEM_CMAC);
  assign cmac_marker    = cmac_item && (item_i.hash_first || item_i.job_last);
  assign adm_item_valid = item_valid_i && (!cmac_item || cmac_marker);
  assign adm_la_hold    = cmac_item && !cmac_in_ready;
  assign cmac_in_valid  = item_valid_i && cmac_item && (!cmac_marker || adm_item_ready);
  assign item_ready_o   = cmac_item ? (cmac_in_ready && (!cmac_marker || adm_item_ready)) :
                                      adm_item_ready;

  jice_cmac_chain #(
    .Cfg(Cfg)
  ) u_cmac (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (cmac_in_valid),
    .in_ready_o (cmac_in_ready),
    .in_item_i  (item_i),
    .in_aes_op_i(aes_op_i),
    .aes_valid_o(chain_valid),
    .aes_ready_i(chain_ready),
    .aes_op_o   (chain_op),
    .aes_meta_o (chain_meta),
    .ret_valid_i(aes_out_valid && aes_out_chain),
    .ret_meta_i (aes_out_cmac),
    .ret_block_i(aes_out_block),
    .mac_valid_o(cmac_mac_valid),
    .mac_job_o  (cmac_mac_job),
    .mac_o      (cmac_mac),
    .busy_o     (cmac_busy)
  );

  jice_gcm_admit #(
    .Cfg(Cfg)
  ) u_admit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .gate_en_i       (gate_en_q),
    .item_valid_i    (adm_item_valid),
    .item_ready_o    (adm_item_ready),
    .item_i          (item_i),
    .aes_op_i        (aes_op_i),
    .la_cred_ok_i    (la_cred_ok),
    .la_take_o       (la_take),
    .inl_item_valid_i(inl_item_valid_i),
    .inl_item_ready_o(inl_item_ready_o),
    .inl_item_i      (inl_item_i),
    .inl_j0_i        (inl_item_j0_i),
    .inl_aes_op_i    (inl_aes_op_i),
    .inl_cred_ok_i   (inl_cred_ok),
    .inl_take_o      (inl_take),
    .hkey_aes_valid_i  (hkey_aes_valid_i),
    .hkey_aes_ready_o  (hkey_aes_ready_o),
    .hkey_aes_i        (hkey_aes_i),
    .lend_wait_i     (lend_hold),
    .la_hash_wait_i  (la_hash_wait),
    .la_share_i      (la_share_i),
    .chain_valid_i   (chain_valid),
    .chain_ready_o   (chain_ready),
    .chain_op_i      (chain_op),
    .la_hold_i       (adm_la_hold),
    .aes_valid_o     (aes_in_valid),
    .aes_ready_i     (aes_in_ready),
    .aes_active_o    (aes_in_active),
    .aes_op_o        (aes_in_op),
    .aes_lent_o      (aes_in_lent),
    .aes_chain_o     (aes_in_chain),
    .dly_push_o      (dly_push),
    .dly_stream_o    (dly_in.stream),
    .dly_j0_o        (dly_in.j0),
    .dly_item_o      (dly_in.item)
  );

  // AES meta: {CMAC chained block, its slot and last flag, lent slot}
  localparam int unsigned AesMetaWidth = 1 + CmacMetaWidth + 1;
  logic [AesMetaWidth-1:0] aes_out_meta;

  jice_aes #(
    .Cfg      (Cfg),
    .MetaWidth(AesMetaWidth)
  ) u_aes (
    .clk_i      (gclk),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .key_purge_i(key_purge_i),
    .in_valid_i (aes_in_valid),
    .in_ready_o (aes_in_ready),
    .in_active_i(aes_in_active),
    .in_op_i    (aes_in_op),
    .in_meta_i  ({aes_in_chain, chain_meta, aes_in_lent}),
    .out_valid_o(aes_out_valid),
    .out_block_o(aes_out_block),
    .out_meta_o (aes_out_meta)
  );

  assign aes_out_lent  = aes_out_meta[0];
  assign aes_out_cmac  = jice_cmac_meta_t'(aes_out_meta[CmacMetaWidth:1]);
  assign aes_out_chain = aes_out_meta[AesMetaWidth-1];

  assign hkey_aes_res_valid_o = aes_out_valid && aes_out_lent && !aes_out_chain;
  assign hkey_aes_res_o       = aes_out_block;

  // Delay FIFO: the item and its stream beside the AES, popped by the item's AES output
  logic       dly_in_ready;
  logic       dly_out_valid;
  logic       dly_pop;
  dly_entry_t dly;

  assign dly_pop = aes_out_valid && !aes_out_lent && !aes_out_chain;

  jice_gcm_fifo #(
    .T    (dly_entry_t),
    .Depth(DlyDepth)
  ) u_dly_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (dly_push),
    .in_ready_o (dly_in_ready),
    .in_data_i  (dly_in),
    .out_valid_o(dly_out_valid),
    .out_ready_i(dly_pop),
    .out_data_o (dly)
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
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .adm_item_i  (item_i),
    .adm_icv_i   ('0),
    .adm_j0_i    (item_i.kind == ITEM_J0),
    .adm_ok_o    (la_cred_ok),
    .adm_take_i  (la_take),
    .aes_valid_i (la_out),
    .aes_j0_i    (dly.j0),
    .aes_item_i  (dly.item),
    .aes_block_i (aes_out_block),
    .aes_oblk_i  (oblk_in),
    .hash_valid_i(gh_hash_valid[StreamLookaside]),
    .hash_i      (gh_hash),
    .mac_valid_i (cmac_mac_valid),
    .mac_job_i   (cmac_mac_job),
    .mac_i       (cmac_mac),
    .oblk_valid_o(oblk_valid_o),
    .oblk_ready_i(oblk_ready_i),
    .oblk_o      (oblk_o),
    .jres_valid_o(jres_valid_o),
    .jres_ready_i(jres_ready_i),
    .jres_o      (jres_o),
    .idle_o      (la_out_idle)
  );

  jice_gcm_out #(
    .Cfg        (Cfg),
    .OblkDepth  (OblkDepth),
    .JobDepth   (InlFrameDepth),
    .InfoAtAdmit(1'b1)
  ) u_inl_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .adm_item_i  (inl_item_i),
    .adm_icv_i   (inl_icv_i),
    .adm_j0_i    (inl_item_j0_i),
    .adm_ok_o    (inl_cred_ok),
    .adm_take_i  (inl_take),
    .aes_valid_i (inl_out),
    .aes_j0_i    (dly.j0),
    .aes_item_i  (dly.item),
    .aes_block_i (aes_out_block),
    .aes_oblk_i  (oblk_in),
    .hash_valid_i(gh_hash_valid[StreamInline]),
    .hash_i      (gh_hash),
    .mac_valid_i (1'b0),
    .mac_job_i   ('0),
    .mac_i       ('0),
    .oblk_valid_o(inl_oblk_valid_o),
    .oblk_ready_i(inl_oblk_ready_i),
    .oblk_o      (inl_oblk_o),
    .jres_valid_o(inl_res_valid_o),
    .jres_ready_i(inl_res_ready_i),
    .jres_o      (inl_res_o),
    .idle_o      (inl_out_idle)
  );

  // -----------------------------------------------------------------------------------------------
  // GHASH: look-aside pending FIFO, H-power tables, lent slots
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
  logic                    la_first;
  logic                    hpow_idle;

  // One clock gate per 130-bit entry, opened by its push
  jice_fifo #(
    .T    (jice_ghash_blk_t),
    .Depth(PendDepth)
  ) u_pend_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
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
  assign la_first                      = gh_push && la_out && gh_in.first;

  jice_gcm_hpow #(
    .Cfg     (Cfg),
    .TagDepth(FirstTagDepth),
    .InlSlots(InlHpowSlots)
  ) u_hpow (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .test_en_i       (test_en_i),
    .key_purge_i     (key_purge_i),
    .hpow_valid_i    (hpow_valid_i),
    .hpow_ready_o    (hpow_ready_o),
    .hpow_job_i      (hpow_job_i),
    .hpow_i          (hpow_i),
    .la_first_i      (la_first),
    .la_first_job_i  (dly.item.job),
    .inl_hpow_valid_i(inl_hpow_valid_i),
    .inl_hpow_ready_o(inl_hpow_ready_o),
    .inl_hpow_i      (inl_hpow_i),
    .gh_hpow_valid_o (gh_hpow_valid),
    .gh_hpow_ready_i (gh_hpow_ready),
    .gh_hpow_o       (gh_hpow),
    .idle_o          (hpow_idle)
  );

  logic         lend_valid;
  logic         gh_lend_ready;
  jice_ghlend_t lend;
  logic         lend_id;
  logic         lend_busy;
  logic         lend_wait_d;
  logic [LendSoonWidth-1:0] lend_soon_d;
  logic [LendSoonWidth-1:0] lend_soon_q;

  // A lent GHASH slot waits at the multiplier, or an install's H-power products are due: the
  // AES input then holds the next inline J0 slot once per frame (where the inline port leaves
  // the gap, inl_port_gaps: a validated one; the port delays the next protected first beat by
  // a cycle), so that frame leaves GHASH a cycle without an inline block AES latency later.
  // The products of an install follow its lent AES slot by LA to LA + LendSoonCycles cycles
  // (context store specification, "Cycles from request to response"), so the holds start with
  // that slot and reach GHASH in time.
  assign lend_wait_d = lend_valid && !gh_lend_ready;

  always_comb begin : p_lend_soon
    lend_soon_d = lend_soon_q;
    if (hkey_aes_valid_i && hkey_aes_ready_o) begin
      lend_soon_d = LendSoonWidth'(LendSoonCycles);
    end else if (lend_soon_q != '0) begin
      lend_soon_d = lend_soon_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lend_wait_q <= 1'b0;
      lend_soon_q <= '0;
    end else begin
      lend_wait_q <= lend_wait_d;
      lend_soon_q <= lend_soon_d;
    end
  end

  assign lend_hold = lend_wait_q || (lend_soon_q != '0);
  // Where the inline port leaves the gaps, the request reaches it from registers; a protected
  // frame whose first beat it took before the request rose gives no gap (its J0 slot is not
  // held either), the next one does
  assign inl_gap_req_o = inl_port_gaps(Cfg) && lend_hold;

  jice_gcm_lend #(
    .LendLimit   (LendLimit),
    .PendCntWidth(PendCntWidth)
  ) u_lend (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .test_en_i     (test_en_i),
    .key_purge_i   (key_purge_i),
    .gate_en_i     (gate_en_q),
    .pend_count_i  (pend_count),
    .iv_hash_valid_i   (iv_hash_valid_i),
    .iv_hash_ready_o   (iv_hash_ready_o),
    .iv_hash_i         (iv_hash_i),
    .hkey_mul_valid_i(hkey_mul_valid_i),
    .hkey_mul_ready_o(hkey_mul_ready_o),
    .hkey_mul_i      (hkey_mul_i),
    .gh_valid_o    (lend_valid),
    .gh_ready_i    (gh_lend_ready),
    .gh_lend_o     (lend),
    .gh_id_o       (lend_id),
    .busy_o        (lend_busy)
  );

  logic         gh_res_valid;
  logic [127:0] gh_res;
  logic         gh_res_id;
  logic         gh_busy;

  jice_ghash #(
    .Cfg(Cfg)
  ) u_ghash (
    .clk_i           (gclk),
    .rst_ni          (rst_ni),
    .test_en_i       (test_en_i),
    .purge_i         (key_purge_i),
    .blk_valid_i     (gh_blk_valid),
    .blk_ready_o     (gh_blk_ready),
    .blk_i           (gh_blk),
    .hpow_valid_i    (gh_hpow_valid),
    .hpow_ready_o    (gh_hpow_ready),
    .hpow_i          (gh_hpow),
    .lend_valid_i    (lend_valid),
    .lend_ready_o    (gh_lend_ready),
    .lend_i          (lend),
    .lend_id_i       (lend_id),
    .hash_valid_o    (gh_hash_valid),
    .hash_o          (gh_hash),
    .lend_res_valid_o(gh_res_valid),
    .lend_res_o      (gh_res),
    .lend_res_id_o   (gh_res_id),
    .busy_o          (gh_busy)
  );

  // Look-aside hashes from the admission of their last item (LEN) to their result: while one is
  // inside, the look-aside minimum share keeps holding inline J0 slots, so that the free AES
  // input cycles reach the multiplier as cycles without an inline block, where the look-ahead
  // issues the hash's tail ("Look-aside minimum share"). At most one per job tag.
  localparam int unsigned LaHashCntWidth = $clog2(Cfg.MaxJobs + 1);
  logic                      la_last_take;  // a look-aside item with the last hash block enters
  logic [LaHashCntWidth-1:0] la_hash_cnt_d;
  logic [LaHashCntWidth-1:0] la_hash_cnt_q;

  assign la_last_take = la_take && item_i.hash_last &&
                        ((item_i.kind == ITEM_AAD) || (item_i.kind == ITEM_TEXT) ||
                         (item_i.kind == ITEM_LEN));

  always_comb begin : p_la_hash_count
    la_hash_cnt_d = la_hash_cnt_q;
    if (la_last_take && !gh_hash_valid[StreamLookaside]) begin
      la_hash_cnt_d = la_hash_cnt_q + 1'b1;
    end else if (gh_hash_valid[StreamLookaside] && !la_last_take) begin
      la_hash_cnt_d = la_hash_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_hash_cnt_q <= '0;
    end else begin
      la_hash_cnt_q <= la_hash_cnt_d;
    end
  end

  assign la_hash_wait = (la_hash_cnt_q != '0);

  assign iv_hash_res_valid_o    = gh_res_valid && (gh_res_id == LendIdIvh);
  assign iv_hash_res_o          = gh_res;
  assign hkey_mul_res_valid_o = gh_res_valid && (gh_res_id == LendIdMul);
  assign hkey_mul_res_o       = gh_res;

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
  // complete hash; a look-ahead holding only an open hash keeps its blocks with the clock off.
  // A lent request counts from its arrival: the slot register is offered only with the gate open.
  assign active = item_valid_i || inl_item_valid_i || inl_busy_i || hkey_aes_valid_i ||
                  hkey_aes_soon_i || lend_busy || (aes_cnt_q != '0) || pend_out_valid || gh_busy ||
                  cmac_busy;

  always_comb begin : p_gate
    idle_cnt_d = idle_cnt_q;
    if (active) begin
      idle_cnt_d = '0;
    end else if (idle_cnt_q != IdleCntWidth'(IdleCycles)) begin
      idle_cnt_d = idle_cnt_q + 1'b1;
    end
    gate_en_d = active || (idle_cnt_q != IdleCntWidth'(IdleCycles));
  end

  assign idle_d = !active && la_out_idle && inl_out_idle && hpow_idle;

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
  // Formatter contract: an item is held until taken (for CMAC items the chaining unit and the
  // admission see it only in the cycles where the other side can take it too)
  `JICE_ASSERT(FmtItemStable_A, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i)
                                && $stable(aes_op_i))
  // FIFOs written behind the AES: the delay FIFO never refuses an admitted item and its head is
  // the item leaving the AES, the pending FIFO has room (lent-slot grant), GHASH takes an inline
  // block in the cycle it arrives
  `JICE_ASSERT(DlyRoom_A, dly_push |-> dly_in_ready)
  `JICE_ASSERT(DlyHead_A, dly_pop |-> dly_out_valid)
  `JICE_ASSERT(PendRoom_A, gh_push && la_out |-> pend_in_ready)
  `JICE_ASSERT(InlGhashTake_A, gh_blk_valid[StreamInline] |-> gh_blk_ready[StreamInline])
  // The gated units run only with the gate open
  `JICE_ASSERT(GateAesOut_A, aes_out_valid |-> gate_en_q)
  logic gh_slot;  // GHASH takes a look-aside block, a lent slot or H powers, or gives a result
  assign gh_slot = (pend_out_valid && gh_blk_ready[StreamLookaside]) ||
                   (lend_valid && gh_lend_ready) || (|(gh_hpow_valid & gh_hpow_ready)) ||
                   (|gh_hash_valid) || gh_res_valid;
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
      assign first_arrive = la_first;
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
    `JICE_ASSERT(HpowBeforeFirst_A, first_arrive |-> (ahead_q != '0))
  end

  // AES input order against an independent record: each handshake of a source (an inline item,
  // the lent slot, a look-aside item, as its sender sees it) pushes that source's own input into
  // a shadow FIFO; each AES output pops the oldest record, which must be a lent slot exactly when
  // the AES meta bit says so and otherwise the delay FIFO head with its stream. A take of one
  // source with another's item, two takes in a cycle, or a delay entry lost, repeated or
  // reordered fails here.
  localparam int unsigned ShadowDepth = AesInFlight + 2;
  localparam int unsigned ShadowPtrWidth = $clog2(ShadowDepth);
  localparam int unsigned ShadowCntWidth = $clog2(ShadowDepth + 1);
  typedef struct packed {
    logic       lent;
    logic       chain;
    logic       stream;
    logic       j0;
    jice_item_t item;
  } shadow_t;
  logic                      sh_inl_take;
  logic                      sh_la_take;
  logic                      sh_lent_take;
  logic                      sh_chain_take;
  logic                      sh_push;
  shadow_t                   sh_in;
  shadow_t                   sh_mem_q   [ShadowDepth];
  logic [ShadowPtrWidth-1:0] sh_wr_d;
  logic [ShadowPtrWidth-1:0] sh_wr_q;
  logic [ShadowPtrWidth-1:0] sh_rd_d;
  logic [ShadowPtrWidth-1:0] sh_rd_q;
  logic [ShadowCntWidth-1:0] sh_cnt_d;
  logic [ShadowCntWidth-1:0] sh_cnt_q;
  shadow_t                   sh_head;

  assign sh_inl_take  = inl_item_valid_i && inl_item_ready_o;
  assign sh_la_take   = adm_item_valid && adm_item_ready;
  assign sh_lent_take = hkey_aes_valid_i && hkey_aes_ready_o;
  assign sh_chain_take = chain_valid && chain_ready;
  assign sh_push      = sh_inl_take || sh_la_take || sh_lent_take || sh_chain_take;
  assign sh_head      = sh_mem_q[sh_rd_q];

  always_comb begin : p_shadow_in
    sh_in.lent   = sh_lent_take;
    sh_in.chain  = sh_chain_take;
    sh_in.stream = sh_inl_take ? 1'(StreamInline) : 1'(StreamLookaside);
    sh_in.j0     = sh_inl_take ? inl_item_j0_i : (item_i.kind == ITEM_J0);
    sh_in.item   = sh_inl_take ? inl_item_i : item_i;
  end

  always_comb begin : p_shadow_ptr
    sh_wr_d  = sh_wr_q;
    sh_rd_d  = sh_rd_q;
    sh_cnt_d = sh_cnt_q;
    if (sh_push) begin
      sh_wr_d = (sh_wr_q == ShadowPtrWidth'(ShadowDepth - 1)) ? '0 : sh_wr_q + 1'b1;
    end
    if (aes_out_valid) begin
      sh_rd_d = (sh_rd_q == ShadowPtrWidth'(ShadowDepth - 1)) ? '0 : sh_rd_q + 1'b1;
    end
    if (sh_push && !aes_out_valid) begin
      sh_cnt_d = sh_cnt_q + 1'b1;
    end else if (aes_out_valid && !sh_push) begin
      sh_cnt_d = sh_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_wr_q  <= '0;
      sh_rd_q  <= '0;
      sh_cnt_q <= '0;
    end else begin
      sh_wr_q  <= sh_wr_d;
      sh_rd_q  <= sh_rd_d;
      sh_cnt_q <= sh_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sh_push) begin
      sh_mem_q[sh_wr_q] <= sh_in;
    end
  end

  `JICE_ASSERT_ONEHOT0(ShadowOneTake_A, {sh_inl_take, sh_la_take, sh_lent_take, sh_chain_take})
  `JICE_ASSERT(ShadowRoom_A,
               sh_push && !aes_out_valid |-> (sh_cnt_q < ShadowCntWidth'(ShadowDepth)))
  logic aes_order_ok;  // the AES output is the oldest record
  assign aes_order_ok = (sh_cnt_q != '0) && (aes_out_lent == sh_head.lent) &&
                        (aes_out_chain == sh_head.chain) &&
                        (sh_head.lent || sh_head.chain ||
                         (dly_out_valid && (dly.stream == sh_head.stream) &&
                          (dly.j0 == sh_head.j0) && (dly.item == sh_head.item)));
  `JICE_ASSERT(AesOrder_A, aes_out_valid |-> aes_order_ok)

  // Forward progress of the lent slots (crypto core specification, section "Lent slots under
  // inline traffic"). AES: while a lent request waits, at most one inline J0 item enters (the
  // one of the frame in progress). GHASH: while an offered lent slot waits, every cycle issues
  // an inline block, and the look-ahead holds at most q - 1 blocks, so at most q - 1 of those
  // cycles can lack an inline block arriving from the AES (each inline frame has one, its J0).
  localparam int unsigned GapCntWidth = $clog2(MaxLanes + 1);
  logic                   lent_aes_wait;
  logic                   lent_j0_take;
  logic [            1:0] lent_j0_cnt_d;
  logic [            1:0] lent_j0_cnt_q;
  logic                   lend_wait;
  logic                   lend_gap;
  logic [GapCntWidth-1:0] lend_gap_cnt_d;
  logic [GapCntWidth-1:0] lend_gap_cnt_q;

  assign lent_aes_wait = hkey_aes_valid_i && !hkey_aes_ready_o;
  assign lent_j0_take  = sh_inl_take && inl_item_j0_i;
  assign lend_wait     = lend_valid && !gh_lend_ready;
  assign lend_gap      = !gh_blk_valid[StreamInline];

  always_comb begin : p_lent_bound
    lent_j0_cnt_d  = '0;
    lend_gap_cnt_d = '0;
    if (lent_aes_wait) begin
      lent_j0_cnt_d = lent_j0_cnt_q + 2'(lent_j0_take && (lent_j0_cnt_q != 2'd3));
    end
    if (lend_wait) begin
      lend_gap_cnt_d = lend_gap_cnt_q + GapCntWidth'(lend_gap);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_j0_cnt_q  <= '0;
      lend_gap_cnt_q <= '0;
    end else begin
      lent_j0_cnt_q  <= lent_j0_cnt_d;
      lend_gap_cnt_q <= lend_gap_cnt_d;
    end
  end

  `JICE_ASSERT(LentAesBound_A, lent_aes_wait && lent_j0_take |-> (lent_j0_cnt_q == '0))

  // Look-aside hashes counted from their last item: one result per counted hash, at most one
  // per job tag
  `JICE_ASSERT(LaHashResult_A, gh_hash_valid[StreamLookaside] |-> (la_hash_cnt_q != '0))
  `JICE_ASSERT(LaHashMax_A, 32'(la_hash_cnt_q) <= Cfg.MaxJobs)

  // Look-aside tail at the multiplier (crypto core specification, "Look-aside minimum share"):
  // while a look-aside hash whose last block has left the AES waits for its result, the
  // look-aside stream moves (a pending FIFO pop or a hash result) or a lent slot is taken within
  // 2q + L + 1 cycles without an inline block arriving at GHASH: q - 1 of them the inline
  // look-ahead can absorb, q - 1 issue held tail blocks without a pop, one issues a block
  // entering from the pending FIFO (a pop), and the last product leaves the multiplier L cycles
  // after its issue; one more for the pending FIFO's registered output
  localparam int unsigned TailGapLimit = 2 * Lanes + MulStages + 1;
  localparam int unsigned TailGapWidth = $clog2(TailGapLimit + 2);
  logic [LaHashCntWidth-1:0] la_tail_cnt_d;  // look-aside last blocks inside GHASH
  logic [LaHashCntWidth-1:0] la_tail_cnt_q;
  logic                      la_tail_in;
  logic                      la_tail_move;
  logic [TailGapWidth-1:0]   la_tail_gap_d;
  logic [TailGapWidth-1:0]   la_tail_gap_q;

  assign la_tail_in   = gh_push && la_out && gh_in.last;
  assign la_tail_move = (pend_out_valid && gh_blk_ready[StreamLookaside]) ||
                        gh_hash_valid[StreamLookaside] || (lend_valid && gh_lend_ready);

  always_comb begin : p_la_tail
    la_tail_cnt_d = la_tail_cnt_q;
    if (la_tail_in && !gh_hash_valid[StreamLookaside]) begin
      la_tail_cnt_d = la_tail_cnt_q + 1'b1;
    end else if (gh_hash_valid[StreamLookaside] && !la_tail_in) begin
      la_tail_cnt_d = la_tail_cnt_q - 1'b1;
    end
    la_tail_gap_d = '0;
    if ((la_tail_cnt_q != '0) && !la_tail_move && (la_tail_gap_q != '1)) begin
      la_tail_gap_d = la_tail_gap_q + TailGapWidth'(!gh_blk_valid[StreamInline]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_tail_cnt_q <= '0;
      la_tail_gap_q <= '0;
    end else begin
      la_tail_cnt_q <= la_tail_cnt_d;
      la_tail_gap_q <= la_tail_gap_d;
    end
  end

  `JICE_ASSERT(LaTailBound_A, 32'(la_tail_gap_q) <= TailGapLimit)
  `JICE_ASSERT(LendWaitBound_A, lend_wait |-> (32'(lend_gap_cnt_q) + 32'(lend_gap) < Lanes))
`endif

endmodule : jice_gcm_core
