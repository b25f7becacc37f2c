// Lent GHASH slots of the crypto core: the formatter's IV hash (id 0) and the H-power unit's raw
// products (id 1) share the GHASH lend port through a round-robin arbiter and a two-entry
// register, so that the GHASH operand selection starts at a register.
//
// A lent slot stops the look-aside stream at the multiplier for a cycle, so it is offered only
// while the GHASH pending FIFO holds fewer than LendLimit blocks (crypto core document, section
// "Credits and FIFO depths"); a slot offered and kept waiting by inline blocks stays offered (the
// GHASH port holds valid), as each such cycle moves an inline block on. The register entries hold
// H powers (the operands of both lenders): the register is a jice_spill_reg, one clock gate
// per entry, and key_purge_i zeroes the empty entries.
// Latency: a slot is offered one cycle after its request is granted; one slot per cycle.
// Handshakes: valid/ready on both lenders and toward GHASH.
`include "jice_assert.svh"
module jice_gcm_lend
  import jice_pkg::*;
  import jice_gcm_core_pkg::*;
#(
  parameter int unsigned LendLimit = 6,  // pending-FIFO fill below which a slot may go
  parameter int unsigned PendCntWidth = 4
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    test_en_i,     // forces the entry clock gates open
  input  logic                    key_purge_i,   // zero the empty entries
  input  logic                    gate_en_i,     // the GHASH clock runs in this cycle
  input  logic [PendCntWidth-1:0] pend_count_i,  // blocks in the GHASH pending FIFO
  // formatter IV hash blocks
  input  logic                    iv_hash_valid_i,
  output logic                    iv_hash_ready_o,
  input  jice_ghlend_t            iv_hash_i,
  // H-power unit raw products
  input  logic                    hkey_mul_valid_i,
  output logic                    hkey_mul_ready_o,
  input  jice_ghlend_t            hkey_mul_i,
  // lent slot towards GHASH
  output logic                    gh_valid_o,
  input  logic                    gh_ready_i,
  output jice_ghlend_t            gh_lend_o,
  output logic                    gh_id_o,
  // a slot is requested, granted or offered
  output logic                    busy_o
);

  `JICE_STATIC_ASSERT(LendLimit_A, LendLimit >= 2,
                      "LendLimit must be at least 2 (pending FIFO room for a lent slot)")

  logic [1:0]     arb_valid;
  logic [1:0]     arb_ready;
  jice_ghlend_t   arb_data  [2];
  logic           arb_out_valid;
  logic           arb_out_ready;
  jice_ghlend_t   arb_out;
  logic           arb_idx;
  jice_gcm_lend_t in_entry;

  assign arb_valid      = {hkey_mul_valid_i, iv_hash_valid_i};
  assign arb_data[0]    = iv_hash_i;
  assign arb_data[1]    = hkey_mul_i;
  assign iv_hash_ready_o    = arb_ready[0];
  assign hkey_mul_ready_o = arb_ready[1];

  jice_rr_arb #(
    .N   (2),
    .T   (jice_ghlend_t),
    .Lock(1'b0)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (arb_valid),
    .in_ready_o (arb_ready),
    .in_data_i  (arb_data),
    .in_last_i  (2'b11),
    .out_valid_o(arb_out_valid),
    .out_ready_i(arb_out_ready),
    .out_data_o (arb_out),
    .out_idx_o  (arb_idx)
  );

  assign in_entry.lend = arb_out;
  assign in_entry.id   = arb_idx;

  // -----------------------------------------------------------------------------------------------
  // Two-entry register: A offers, B catches a slot while A waits; an entry that ends the cycle
  // empty is zeroed on a purge
  // -----------------------------------------------------------------------------------------------
  logic           out_valid;
  logic           out_ready;
  jice_gcm_lend_t out_entry;

  jice_spill_reg #(
    .T(jice_gcm_lend_t)
  ) u_entries (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (key_purge_i),
    .in_valid_i (arb_out_valid),
    .in_ready_o (arb_out_ready),
    .in_data_i  (in_entry),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_entry)
  );

  // -----------------------------------------------------------------------------------------------
  // Offer towards GHASH
  // -----------------------------------------------------------------------------------------------
  logic lend_ok;
  logic hold_d;
  logic hold_q;

  assign lend_ok    = gate_en_i && (hold_q || (32'(pend_count_i) < LendLimit));
  assign out_ready  = lend_ok && gh_ready_i;
  assign hold_d     = out_valid && lend_ok && !gh_ready_i;
  assign gh_valid_o = out_valid && lend_ok;
  assign gh_lend_o  = out_entry.lend;
  assign gh_id_o    = out_entry.id;
  assign busy_o     = iv_hash_valid_i || hkey_mul_valid_i || arb_out_valid || out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  `JICE_ASSERT(OfferStable_A, gh_valid_o && !gh_ready_i |=> gh_valid_o && $stable
                              ({gh_lend_o, gh_id_o}))
  `JICE_ASSERT(IvhStable_A, iv_hash_valid_i && !iv_hash_ready_o |=> iv_hash_valid_i && $stable
                            (iv_hash_i))
  `JICE_ASSERT(HkMulStable_A, hkey_mul_valid_i && !hkey_mul_ready_o |=> hkey_mul_valid_i && $stable
                              (hkey_mul_i))

endmodule : jice_gcm_lend
