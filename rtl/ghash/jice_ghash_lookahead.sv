// Tail-power look-ahead of one data stream of jice_ghash (modified Horner form: no block count in
// advance). It holds up to q - 1 blocks of the stream. A block leaves towards the multiplier with
// H^q once q - 1 later blocks of its hash are behind it (held, or the input block), and the last
// q' = min(q, n) blocks of an n-block hash leave with H^q'..H^1 once its last block is held or at
// the input.
// The head is the oldest held block, or the input block itself when none is held (bypass). It can
// issue when its hash is complete or q - 1 later blocks are there; a first block also needs the
// hash's H powers, which it takes as it issues and which are kept for the later blocks.
// Latency: a head issues in the cycle the multiplier grants it (issue_i); with the multiplier
// free, block i of an n-block hash issues in the cycle block min(i + q - 1, n - 1) arrives, and
// the last block min(q, n) - 1 cycles after it arrived.
// Handshakes: blk and hpow are valid/ready. blk_ready_o is high while a block can be held or
// the head issues: a stream granted whenever its head can issue never sees it low. hpow_ready_o
// is high exactly when a first block issues. issue_i only with issue_valid_o.
// The power register and each held entry run on their own clock gates, opened by their loads;
// purge_i zeroes the power register when no hash of the stream is open (its powers serve no
// block any more). The held blocks are text and AAD, not key material: a purge leaves them.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ghash_lookahead
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam int unsigned Lanes = Cfg.GhashLanes,
  localparam int unsigned PowWidth = jice_pow_width(Cfg)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                test_en_i,      // forces the power register's clock gate open
  input  logic                purge_i,        // key purge: clear the powers of a closed hash
  // blocks of the stream
  input  logic                blk_valid_i,
  output logic                blk_ready_o,
  input  jice_ghash_blk_t     blk_i,
  // H powers of the stream's next hash: hpow_i[i] = H^(i+1)
  input  logic                hpow_valid_i,
  output logic                hpow_ready_o,
  input  jice_hpow_t          hpow_i,
  // head block towards the multiplier
  output logic                issue_valid_o,  // the head can issue in this cycle
  input  logic                issue_i,        // the multiplier takes the head
  output jice_ghash_blk_t     issue_blk_o,
  output logic [127:0]        issue_h_o,      // H^pow of the head
  // a complete hash is held: its blocks issue without further input
  output logic                pending_o,
  // a hash is open: its first block issued, its last one not yet
  output logic                open_o
);

  `JICE_STATIC_ASSERT(LanesRange_A, Lanes >= 1 && Lanes <= MaxLanes, "Cfg.GhashLanes must be 1..8")

  localparam int unsigned Depth = Lanes - 1;  // blocks held at most
  localparam int unsigned Slots = (Depth > 0) ? Depth : 1;  // storage; unused when q = 1
  localparam int unsigned CntWidth = $clog2(Lanes + 1);

  logic            [CntWidth-1:0] cnt_d;
  logic            [CntWidth-1:0] cnt_q;
  jice_ghash_blk_t                ent_q     [Slots];
  jice_ghash_blk_t                head;
  logic                           held;
  logic            [   Slots-1:0] held_last;  // entry i holds the last block of a hash
  logic                           done_held;
  logic                           full;
  logic                           issuable;
  logic            [PowWidth-1:0] pow;
  logic                           bypass;
  logic                           shift;
  logic                           push;

  assign held = (cnt_q != '0);
  assign full = (cnt_q == CntWidth'(Depth));
  assign head = held ? ent_q[0] : blk_i;

  always_comb begin : p_held_last
    for (int unsigned i = 0; i < Slots; i++) begin
      held_last[i] = (CntWidth'(i) < cnt_q) && ent_q[i].last;
    end
  end

  assign done_held = |held_last;

  // The head's hash ends at the first held last block (power = its distance + 1), else at the
  // input block when that is a last one (power = blocks held + 1); otherwise the head needs
  // q - 1 later blocks behind it and takes H^q. Held blocks belong to at most two hashes, and
  // the input belongs to the head's hash whenever no held block is a last one.
  always_comb begin : p_pow
    pow = PowWidth'(Lanes);
    if (blk_valid_i && blk_i.last) begin
      pow = PowWidth'(cnt_q) + 1'b1;
    end
    for (int i = Slots - 1; i >= 0; i--) begin
      if (held_last[i]) begin
        pow = PowWidth'(i + 1);
      end
    end
  end

  assign issuable      = done_held || (blk_valid_i && (blk_i.last || full));
  assign issue_valid_o = issuable && (!head.first || hpow_valid_i);
  assign hpow_ready_o  = issue_i && head.first;
  assign issue_blk_o   = head;
  assign pending_o     = done_held;

  // H power of the head: from the port for a first block, else from the hash's register
  jice_hpow_t   hpow_q;
  logic [127:0] hsel_q;
  logic [127:0] hsel_i;

  always_comb begin : p_hpow_select
    hsel_q = '0;
    hsel_i = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (pow == PowWidth'(j + 1)) begin
        hsel_q = hpow_q[j];
        hsel_i = hpow_i[j];
      end
    end
  end

  assign issue_h_o = head.first ? hsel_i : hsel_q;

  // A hash is open from the issue of its first block to the issue of its last one
  logic open_d;
  logic open_q;
  logic hpow_take;
  logic hpow_clear;
  logic hpow_clk;
  jice_hpow_t hpow_d;

  assign open_d     = issue_i ? !head.last : open_q;
  assign open_o     = open_q;
  assign hpow_take  = hpow_valid_i && hpow_ready_o;
  assign hpow_clear = purge_i && !open_q && !hpow_take;
  assign hpow_d     = hpow_take ? hpow_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_d;
    end
  end

  // The gate opens only for a take or a clear: the powers of an open hash must be kept while
  // the next hash's powers wait at the port, so the gate has no coarse superset here
  jice_clk_gate u_hpow_cg (
    .clk_i    (clk_i),
    .en_i     (hpow_take || hpow_clear),
    .test_en_i(test_en_i),
    .clk_o    (hpow_clk)
  );

  always_ff @(posedge hpow_clk) begin
    hpow_q <= hpow_d;
  end

  // Held blocks: the head leaves by a shift; the input goes to the first free entry unless it
  // issues itself (nothing held)
  assign bypass      = issue_i && !held;
  assign shift       = issue_i && held;
  assign blk_ready_o = !full || issue_i;
  assign push        = blk_valid_i && blk_ready_o && !bypass;

  always_comb begin : p_count
    cnt_d = cnt_q;
    if (push && !shift) begin
      cnt_d = cnt_q + 1'b1;
    end else if (shift && !push) begin
      cnt_d = cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  if (Depth > 0) begin : g_hold
    logic [CntWidth-1:0] free_slot;  // entry the input goes to

    assign free_slot = shift ? (cnt_q - 1'b1) : cnt_q;

    for (genvar i = 0; i < Slots; i++) begin : g_ent
      logic            from_next;
      logic            we;
      jice_ghash_blk_t ent_d;
      if (i + 1 < Slots) begin : g_mid
        assign from_next = shift && (CntWidth'(i + 1) < cnt_q);
        assign ent_d     = from_next ? ent_q[i+1] : blk_i;
      end else begin : g_end
        assign from_next = 1'b0;
        assign ent_d     = blk_i;
      end
      assign we = from_next || (push && (free_slot == CntWidth'(i)));
      // Each entry (a 130-bit block) on its own clock gate, opened by its write
      logic ent_clk;
      jice_clk_gate u_ent_cg (
        .clk_i    (clk_i),
        .en_i     (we),
        .test_en_i(test_en_i),
        .clk_o    (ent_clk)
      );
      jice_ghash_blk_t ent_bank_q;
      always_ff @(posedge ent_clk) begin
        ent_bank_q <= ent_d;
      end
      assign ent_q[i] = ent_bank_q;
    end
  end else begin : g_no_hold
    // q = 1: every block issues from the input
    assign ent_q[0] = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  `JICE_ASSERT(BlkStable_A, blk_valid_i && !blk_ready_o |=> blk_valid_i && $stable(blk_i))
  `JICE_ASSERT(HpowStable_A, hpow_valid_i && !hpow_ready_o |=> hpow_valid_i && $stable(hpow_i))
  `JICE_ASSERT(IssueValid_A, issue_i |-> issue_valid_o)
  `JICE_ASSERT(CountRange_A, cnt_q <= CntWidth'(Depth))
  // H^q only with q - 1 later blocks of the hash behind the head
  `JICE_ASSERT(PowFull_A, issue_i && (pow == PowWidth'(Lanes)) |-> full && blk_valid_i)

  // Framing of the input and powers of the issued blocks: 1..q, 1 exactly on the last block,
  // counting down by one in the tail
  logic                accept_open_q;  // the last accepted block was not a last one
  logic [PowWidth-1:0] issue_pow_q;
  logic                pow_down;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_open_q <= 1'b0;
      issue_pow_q   <= '0;
    end else begin
      if (blk_valid_i && blk_ready_o) begin
        accept_open_q <= !blk_i.last;
      end
      if (issue_i) begin
        issue_pow_q <= pow;
      end
    end
  end

  assign pow_down = (pow == issue_pow_q - 1'b1);

  `JICE_ASSERT(Framing_A, blk_valid_i |-> (blk_i.first == !accept_open_q))
  `JICE_ASSERT(IssueFraming_A, issue_i |-> (head.first == !open_q))
  `JICE_ASSERT(PowMin_A, issue_i |-> (pow != '0))
  if (Lanes < (1 << PowWidth) - 1) begin : g_pow_max
    `JICE_ASSERT(PowMax_A, issue_i |-> (pow <= PowWidth'(Lanes)))
  end
  if (Lanes > 1) begin : g_pow_last
    `JICE_ASSERT(PowLast_A, issue_i |-> (head.last == (pow == PowWidth'(1))))
  end
  `JICE_ASSERT(PowCountDown_A, issue_i && open_q && (issue_pow_q < PowWidth'(Lanes)) |-> pow_down)
`endif

endmodule : jice_ghash_lookahead
