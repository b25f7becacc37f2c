// AES input arbitration of the crypto core: one item or lent slot per cycle into jice_aes.
// Priority: an inline slot, in the cycle it is valid, when the gate is open and its stream holds
// a credit for every entry it will write (strict priority at block granularity: a look-aside job
// is paused between two items, never drained first; an inline slot without credits lets the
// others go); then the lent AES slot hkey_aes (AES meta bit, no delay-FIFO entry); then a
// look-aside item with its credits. An inline slot is an AAD, TEXT or LEN item; a frame's first
// hash slot also carries its J0 (inl_j0_i: the AES operand is J0's). Forward progress: while the
// lent AES slot has lost the AES input to an inline slot, or a lent GHASH slot waits at the
// multiplier, or the look-aside minimum share is due (la_share_i = N > 0: N inline slots have
// entered while a look-aside item or CMAC chained block waited, or while a look-aside hash whose
// last item has entered waits for its result), the next J0 slot waits for one cycle in which
// the AES can take an input (once), so the frame leaves one AES input cycle free and, after the
// AES, one cycle without an inline block at GHASH; no frame is cut by a gap between its slots.
// N = 0 keeps strict inline priority. No protected J0 slot waits for a lent GHASH slot where the
// inline port leaves that free cycle before each protected frame (inl_port_gaps).
// An admitted item also enters the delay FIFO with its stream and J0 flag. inl_item_ready_o
// depends on registers (gate, AES, credits, lent waits, share) and on the inline slot's kind and
// flags; item_ready_o and hkey_aes_ready_o also on inl_item_valid_i.
// CMAC: the chained-block requests of jice_cmac_chain share the last place with the look-aside
// items in turn (after a contention the loser goes first); la_hold_i stops a look-aside item
// whose CMAC side cannot take it in this cycle (a marker enters only with its block).
// Latency: none (combinational selection into the AES input). Handshakes: valid/ready (4 inputs).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_gcm_admit
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
  import jice_gcm_core_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  // the AES and GHASH clock runs in this cycle
  input  logic          gate_en_i,
  // look-aside items and their credits
  input  logic          item_valid_i,
  output logic          item_ready_o,
  input  jice_item_t    item_i,
  input  jice_aes_op_t  aes_op_i,
  input  logic          la_cred_ok_i,
  output logic          la_take_o,
  // inline items and their credits
  input  logic          inl_item_valid_i,
  output logic          inl_item_ready_o,
  input  jice_item_t    inl_item_i,
  input  logic          inl_j0_i,      // the slot carries the frame's J0 (inl_aes_op_i is J0's)
  input  jice_aes_op_t  inl_aes_op_i,
  input  logic          inl_cred_ok_i,
  output logic          inl_take_o,
  // lent AES slot of the H-power unit
  input  logic          hkey_aes_valid_i,
  output logic          hkey_aes_ready_o,
  input  jice_aeslend_t hkey_aes_i,
  // a lent GHASH slot waits at the multiplier (registered)
  input  logic          lend_wait_i,
  // a look-aside hash whose last item has entered the AES has no result yet (registered)
  input  logic          la_hash_wait_i,
  // look-aside minimum share: inline slots after which a waiting look-aside item goes first
  input  logic [7:0]    la_share_i,
  // CMAC chained blocks (jice_cmac_chain), and the hold of a CMAC marker
  input  logic          chain_valid_i,
  output logic          chain_ready_o,
  input  jice_aes_op_t  chain_op_i,
  input  logic          la_hold_i,
  // AES input
  output logic          aes_valid_o,
  input  logic          aes_ready_i,
  output logic          aes_active_o,  // the cipher runs: J0, TEXT and lent slots
  output jice_aes_op_t  aes_op_o,
  output logic          aes_lent_o,    // AES meta bit: a lent slot
  output logic          aes_chain_o,   // AES meta bit: a CMAC chained block
  // delay FIFO entry of an admitted item
  output logic          dly_push_o,
  output logic          dly_stream_o,
  output logic          dly_j0_o,      // the AES output of the slot is E(K, J0)
  output jice_item_t    dly_item_o
);

  logic inl_hold;
  logic inl_ok;
  logic inl_go;
  logic hk_sel;
  logic la_ok;
  logic inl_take;
  logic hk_take;
  logic la_take;
  logic lent_wait_d;
  logic lent_wait_q;
  logic j0_held_d;
  logic j0_held_q;
  logic base_ok;       // no inline item and no lent slot takes the AES input
  logic la_want;
  logic chain_ok;
  logic chain_sel;
  logic chain_take;
  logic chain_turn_d;  // the chained block goes first at the next contention
  logic chain_turn_q;
  logic       la_wait;      // a look-aside item or chained block waits with its credits
  logic       la_wait_q;
  logic [7:0] share_cnt_d;  // inline slots taken while the look-aside side waited
  logic [7:0] share_cnt_q;
  logic       share_due_d;  // the look-aside side has its share due: hold the next J0 slot
  logic       share_due_q;
  logic       j0_hold_cycle;  // the first cycle of a J0 hold in which the AES can take an input
  logic       share_served;   // the look-aside side had its AES input cycle
  logic       lend_hold;      // a lent GHASH slot holds this J0 slot

  localparam bit InlPortGaps = inl_port_gaps(Cfg);

  // in_ready of the AES comes from registers: the AES sees a valid only when it can take it.
  // A waiting lent slot holds back an inline J0 slot only, and only for one cycle: the slots of
  // a frame enter back to back, as the egress hold of the inline port counts from the J0 slot.
  assign lend_hold        = lend_wait_i && !(InlPortGaps && (inl_item_i.dir == ItemDirEncrypt));
  assign inl_hold         = inl_j0_i && (lent_wait_q ||
                                         ((lend_hold || share_due_q) && !j0_held_q));
  assign inl_ok           = gate_en_i && inl_cred_ok_i && !inl_hold;
  assign inl_go           = inl_ok && inl_item_valid_i;
  assign hk_sel           = gate_en_i && hkey_aes_valid_i && !inl_go;
  assign base_ok          = gate_en_i && !hkey_aes_valid_i && !inl_go;
  assign la_want          = item_valid_i && la_cred_ok_i && !la_hold_i;
  assign la_ok            = base_ok && la_cred_ok_i && !la_hold_i &&
                            !(chain_valid_i && chain_turn_q);
  assign chain_ok         = base_ok && !(la_want && !chain_turn_q);
  assign chain_sel        = chain_ok && chain_valid_i;
  assign inl_item_ready_o = inl_ok && aes_ready_i;
  assign hkey_aes_ready_o = hk_sel && aes_ready_i;
  assign item_ready_o     = la_ok && aes_ready_i;
  assign chain_ready_o    = chain_ok && aes_ready_i;
  assign inl_take         = inl_item_valid_i && inl_item_ready_o;
  assign hk_take          = hkey_aes_valid_i && hkey_aes_ready_o;
  assign la_take          = item_valid_i && item_ready_o;
  assign chain_take       = chain_valid_i && chain_ready_o;
  assign inl_take_o       = inl_take;
  assign la_take_o        = la_take;
  assign aes_valid_o      = inl_take || hk_take || la_take || chain_take;
  assign aes_lent_o       = hk_sel;
  assign aes_chain_o      = chain_sel;

  // CMAC turn: a contention lost by one of the two makes it the first at the next one
  always_comb begin : p_chain_turn
    chain_turn_d = chain_turn_q;
    if (la_take && chain_valid_i) begin
      chain_turn_d = 1'b1;
    end else if (chain_take && la_want) begin
      chain_turn_d = 1'b0;
    end
  end

  // Look-aside share: count the inline slots taken while the look-aside side waited (as seen a
  // cycle earlier: registers only reach inl_item_ready_o); due after N of them, until the
  // look-aside side takes a cycle, or the held J0 cycle passes without a lent AES slot taking
  // it (a look-aside hash inside GHASH needs that cycle free, as a gap at the multiplier), or
  // the look-aside side stops waiting
  assign la_wait       = la_want || chain_valid_i || la_hash_wait_i;
  assign j0_hold_cycle = inl_item_valid_i && gate_en_i && aes_ready_i && inl_hold && !j0_held_q;
  assign share_served  = la_take || chain_take || (j0_hold_cycle && !hk_take);

  always_comb begin : p_share
    share_cnt_d = share_cnt_q;
    share_due_d = share_due_q;
    if ((la_share_i == '0) || !la_wait_q || share_served) begin
      share_cnt_d = '0;
      share_due_d = 1'b0;
    end else if (inl_take && !share_due_q) begin
      share_cnt_d = share_cnt_q + 8'd1;
      share_due_d = (share_cnt_d >= la_share_i);
    end
  end

  // The lent request has lost the AES input to an inline item; it holds until it is taken
  always_comb begin : p_lent_wait
    lent_wait_d = lent_wait_q;
    if (hk_take) begin
      lent_wait_d = 1'b0;
    end else if (hkey_aes_valid_i && inl_take) begin
      lent_wait_d = 1'b1;
    end
  end

  // A J0 slot held for a lent GHASH slot or the share goes after one cycle in which the AES could
  // take an input (the iterative AES takes one only when a loop slot is free: a held cycle
  // without one would free nothing); held for the lent AES slot, it waits until that slot is
  // taken
  always_comb begin : p_j0_held
    j0_held_d = j0_held_q;
    if (inl_take) begin
      j0_held_d = 1'b0;
    end else if (j0_hold_cycle) begin
      j0_held_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_wait_q  <= 1'b0;
      j0_held_q    <= 1'b0;
      chain_turn_q <= 1'b0;
      la_wait_q    <= 1'b0;
      share_cnt_q  <= '0;
      share_due_q  <= 1'b0;
    end else begin
      lent_wait_q  <= lent_wait_d;
      j0_held_q    <= j0_held_d;
      chain_turn_q <= chain_turn_d;
      la_wait_q    <= la_wait;
      share_cnt_q  <= share_cnt_d;
      share_due_q  <= share_due_d;
    end
  end

  always_comb begin : p_aes_in
    if (inl_go) begin
      aes_op_o     = inl_aes_op_i;
      aes_active_o = inl_j0_i || (inl_item_i.kind == ITEM_TEXT);
    end else if (hk_sel) begin
      aes_op_o.ctr      = hkey_aes_i.blk;
      aes_op_o.key      = hkey_aes_i.key;
      aes_op_o.key_size = hkey_aes_i.key_size;
      aes_active_o      = 1'b1;
    end else if (chain_sel) begin
      aes_op_o     = chain_op_i;
      aes_active_o = 1'b1;
    end else begin
      aes_op_o     = aes_op_i;
      aes_active_o = (item_i.kind == ITEM_J0) || (item_i.kind == ITEM_TEXT);
    end
  end

  assign dly_push_o   = inl_take || la_take;
  assign dly_stream_o = inl_go ? 1'(StreamInline) : 1'(StreamLookaside);
  assign dly_j0_o     = inl_go ? inl_j0_i : (item_i.kind == ITEM_J0);
  assign dly_item_o   = inl_go ? inl_item_i : item_i;

  // Input handshakes
  `JICE_ASSERT(ItemStable_A, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i)
                             && $stable(aes_op_i))
  `JICE_ASSERT(InlItemStable_A,
               inl_item_valid_i && !inl_item_ready_o |=> inl_item_valid_i && $stable(inl_item_i)
               && $stable(inl_j0_i) && $stable(inl_aes_op_i))
  `JICE_ASSERT(HkAesStable_A, hkey_aes_valid_i && !hkey_aes_ready_o |=> hkey_aes_valid_i && $stable
                              (hkey_aes_i))
  // Inline contract: AAD, TEXT and LEN slots with a 16-byte tag; J0 rides a frame's first hash
  // item, which is never a TEXT block (every frame has AAD bytes or is empty)
  logic inl_kind_ok;  // an inline slot is AAD, TEXT or LEN
  logic inl_j0_ok;  // J0 exactly on the first hash slot, never on TEXT
  assign inl_kind_ok = (inl_item_i.kind == ITEM_AAD) || (inl_item_i.kind == ITEM_TEXT) ||
                       (inl_item_i.kind == ITEM_LEN);
  assign inl_j0_ok = (inl_j0_i == inl_item_i.hash_first) &&
                     (!inl_j0_i || (inl_item_i.kind != ITEM_TEXT));
  `JICE_ASSERT(InlKind_A, inl_item_valid_i |-> inl_kind_ok && (inl_item_i.tag_len == 5'd16))
  `JICE_ASSERT(InlJ0First_A, inl_item_valid_i |-> inl_j0_ok)
  // A J0 slot held for a lent GHASH slot alone is not held twice
  `JICE_ASSERT(J0HeldOnce_A, j0_held_q && inl_item_valid_i && !lent_wait_q |-> !inl_hold)
  // At most one source is taken per cycle, and a lent request lives until it is taken
  `JICE_ASSERT_ONEHOT0(OneTake_A, {inl_take, hk_take, la_take, chain_take})
  `JICE_ASSERT(ChainStable_A, chain_valid_i && !chain_ready_o |=> chain_valid_i && $stable
                              (chain_op_i))
  `JICE_ASSERT(LentWaitValid_A, lent_wait_q |-> hkey_aes_valid_i)
  // Look-aside share: the count stops at N (never wraps), and with N = 0 nothing is held for it
  `JICE_ASSERT(
    ShareCntNoWrap_A,
    inl_take && la_wait_q && !share_due_q && (la_share_i != '0) |-> (share_cnt_q != 8'hFF))
  `JICE_ASSERT(ShareOffNoHold_A, (la_share_i == '0) |=> !share_due_q)
  // While the share is due no inline J0 slot enters without its held cycle: the look-aside side
  // gets an AES input cycle before the next frame starts (unless a lent AES slot takes it)
  `JICE_ASSERT(ShareJ0Held_A, inl_take && inl_j0_i && share_due_q |-> j0_held_q)
  // The order of the takes is checked against an independent record at the AES output
  // (jice_gcm_core, AesOrder_A); the bound of the lent slot's wait by counting frames
  // (jice_gcm_core, LentAesBound_A)

endmodule : jice_gcm_admit
