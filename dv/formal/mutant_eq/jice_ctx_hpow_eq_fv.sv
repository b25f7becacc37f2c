// Equivalence miter of jice_ctx_hpow and its copy with the fault c10 of the mutant table (reset
// value of issued_q 1 instead of 0), for SymbiYosys through read_slang with the clock free
// (multiclock: the power registers are clock-gated banks, read in the latch-and-AND form of
// jice_clk_gate). Both copies take the same free inputs (test_en_i low) from the same initial
// state: reset in the first step, and the registers without reset (power banks) and their gated
// clocks assumed equal there, as one power-up state feeds both. Claim (EqOutputs_A, EqMulReq_A):
// every output is equal at every step, except the payload of the lent multiply request, which is
// equal whenever it is offered (hkey_mul_valid_o) and outside reset and the cycle after it (a
// valid/ready payload means nothing without valid). Lemmas that make the claim inductive, also
// asserted (they read the copies' registers): state, round counters and power banks equal at
// every step; issued_q equal from the first clock edge after reset on.
`include "jice_cfg_types.svh"
module jice_ctx_hpow_eq_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg)
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 start_i,
  input logic [KeyBits-1:0]   key_i,
  input jice_key_size_e       key_size_i,
  input logic                 clear_i,
  input logic                 hkey_aes_ready_i,
  input logic                 hkey_aes_res_valid_i,
  input logic [BlockBits-1:0] hkey_aes_res_i,
  input logic                 hkey_mul_ready_i,
  input logic                 hkey_mul_res_valid_i,
  input logic [BlockBits-1:0] hkey_mul_res_i
);

  // Outputs of the original (a) and the mutated copy (b)
  typedef struct packed {
    logic          done;
    jice_hpow_t    hpow;
    logic          aes_valid;
    jice_aeslend_t aes;
    logic          mul_valid;
  } outs_t;

  outs_t        out_a;
  outs_t        out_b;
  jice_ghlend_t mul_a;
  jice_ghlend_t mul_b;

  jice_ctx_hpow #(
    .Cfg(Cfg)
  ) u_a (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .test_en_i           (1'b0),
    .start_i             (start_i),
    .key_i               (key_i),
    .key_size_i          (key_size_i),
    .clear_i             (clear_i),
    .done_o              (out_a.done),
    .hpow_o              (out_a.hpow),
    .hkey_aes_valid_o    (out_a.aes_valid),
    .hkey_aes_ready_i    (hkey_aes_ready_i),
    .hkey_aes_o          (out_a.aes),
    .hkey_aes_res_valid_i(hkey_aes_res_valid_i),
    .hkey_aes_res_i      (hkey_aes_res_i),
    .hkey_mul_valid_o    (out_a.mul_valid),
    .hkey_mul_ready_i    (hkey_mul_ready_i),
    .hkey_mul_o          (mul_a),
    .hkey_mul_res_valid_i(hkey_mul_res_valid_i),
    .hkey_mul_res_i      (hkey_mul_res_i)
  );

  jice_ctx_hpow_c10 #(
    .Cfg(Cfg)
  ) u_b (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .test_en_i           (1'b0),
    .start_i             (start_i),
    .key_i               (key_i),
    .key_size_i          (key_size_i),
    .clear_i             (clear_i),
    .done_o              (out_b.done),
    .hpow_o              (out_b.hpow),
    .hkey_aes_valid_o    (out_b.aes_valid),
    .hkey_aes_ready_i    (hkey_aes_ready_i),
    .hkey_aes_o          (out_b.aes),
    .hkey_aes_res_valid_i(hkey_aes_res_valid_i),
    .hkey_aes_res_i      (hkey_aes_res_i),
    .hkey_mul_valid_o    (out_b.mul_valid),
    .hkey_mul_ready_i    (hkey_mul_ready_i),
    .hkey_mul_o          (mul_b),
    .hkey_mul_res_valid_i(hkey_mul_res_valid_i),
    .hkey_mul_res_i      (hkey_mul_res_i)
  );

  // High in reset and until the first clock edge after it (the cycle in which the reset values
  // are still visible)
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  // The initializer marks the first step of the proof (formal only)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic regs_equal;  // the registers without reset (power banks)
  logic gates_equal;  // their gated clocks

  assign regs_equal = (u_a.hpow_q == u_b.hpow_q);

  logic [Cfg.GhashLanes-1:0] gate_eq;

  for (genvar i = 0; i < Cfg.GhashLanes; i++) begin : g_gate
    assign gate_eq[i] = (u_a.g_pow[i].pow_clk == u_b.g_pow[i].pow_clk);
  end

  assign gates_equal = &gate_eq;

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
      SameStart_M : assume (regs_equal && gates_equal);
    end
  end

  always_comb begin
    if (!init_q) begin
      EqOutputs_A : assert (out_a == out_b);
      EqMulReq_A : assert (!(out_a.mul_valid || !fresh_q) || (mul_a == mul_b));
      EqState_A : assert ((u_a.state_q == u_b.state_q) && (u_a.base_q == u_b.base_q) &&
                          (u_a.recv_q == u_b.recv_q));
      EqPowers_A : assert (regs_equal && gates_equal);
      EqIssued_A : assert (fresh_q || (u_a.issued_q == u_b.issued_q));
      // Reachability (cover run): the copies differ in the cycle after reset, a product is
      // requested and taken, the computation ends
      IssuedDiffers_C : cover (rst_ni && (u_a.issued_q != u_b.issued_q));
      MulTaken_C : cover (out_a.mul_valid && hkey_mul_ready_i);
      Done_C : cover (rst_ni && out_a.done);
    end
  end
  // verilog_format: on

endmodule : jice_ctx_hpow_eq_fv
