// H-power unit of the context store: H = E(K, 0^128) through the lent AES slot, then H^2..H^q
// through the lent GHASH raw multiply (x * h) in rounds of independent products that follow
// each other through the pipelined multiplier: round r (base b = 2^(r-1)) computes
// H^(b+j) = H^b * H^j for j = 1..min(b, q - b), all from powers of earlier rounds, so the
// products of a round are in flight together. q = 4: H^2; then H^3 and H^4 together.
//
// start_i starts a computation with key_i and key_size_i, which stay stable until done_o.
// done_o stays high, with the powers on hpow_o, until clear_i, which zeroes the power registers
// (no H bits stay behind once they are written to the context RAM; the key purge clears them
// again). Each power register is a clock-gated bank loaded only when it takes a value.
// Latency: LA + ceil(log2 q) LM + q + 1 cycles from start_i to done_o with ready slots (LA, LM:
// lent AES and multiply latency, transfer to result).
// Handshakes: hkey_aes and hkey_mul valid/ready from registers with stable payload; the results
// have no ready, return in request order and are expected only while requests are out.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_hpow
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,  // forces the clock gates open
  // control
  input  logic                 start_i,
  input  logic [KeyBits-1:0]   key_i,
  input  jice_key_size_e       key_size_i,
  input  logic                 clear_i,
  output logic                 done_o,
  output jice_hpow_t           hpow_o,
  // lent AES slot
  output logic                 hkey_aes_valid_o,
  input  logic                 hkey_aes_ready_i,
  output jice_aeslend_t        hkey_aes_o,
  input  logic                 hkey_aes_res_valid_i,
  input  logic [BlockBits-1:0] hkey_aes_res_i,
  // lent GHASH raw multiply
  output logic                 hkey_mul_valid_o,
  input  logic                 hkey_mul_ready_i,
  output jice_ghlend_t         hkey_mul_o,
  input  logic                 hkey_mul_res_valid_i,
  input  logic [BlockBits-1:0] hkey_mul_res_i
);

  localparam int unsigned GhashLanes = Cfg.GhashLanes;

  `JICE_STATIC_ASSERT(LanesCheck_A, (GhashLanes >= 1) && (GhashLanes <= 8),
                      "Cfg.GhashLanes must be 1..8")

  // Power index 0..q-1 (H^(i+1)), and counts and bases 0..q
  localparam int unsigned PowIdxWidth = (GhashLanes > 1) ? $clog2(GhashLanes) : 1;
  localparam int unsigned CntWidth = $clog2(GhashLanes + 1);

  typedef enum logic [2:0] {
    HP_IDLE,
    HP_AES_REQ,   // lent AES slot requested
    HP_AES_WAIT,  // waiting for E(K, 0^128)
    HP_MUL,       // products of the current round requested and returning
    HP_DONE
  } hp_state_e;

  hp_state_e state_d;
  hp_state_e state_q;
  logic [CntWidth-1:0] base_d;  // b: the round computes H^(b+1)..H^(b+n) from H^b
  logic [CntWidth-1:0] base_q;
  logic [CntWidth-1:0] issued_d;  // products of the round requested
  logic [CntWidth-1:0] issued_q;
  logic [CntWidth-1:0] recv_d;  // products of the round returned
  logic [CntWidth-1:0] recv_q;
  logic [CntWidth-1:0] round_len;  // n = min(b, q - b)
  logic [CntWidth-1:0] next_base;
  logic round_last;  // the result of this cycle closes the round
  logic mul_take;
  jice_hpow_t hpow_q;
  logic [GhashLanes-1:0] hpow_load;
  logic [BlockBits-1:0] hpow_in;
  logic [PowIdxWidth-1:0] res_idx;  // H^(b + recv + 1) lands at index b + recv
  logic [PowIdxWidth-1:0] x_idx;
  logic [PowIdxWidth-1:0] h_idx;

  assign round_len  = (base_q <= CntWidth'(GhashLanes) - base_q) ? base_q :
                      CntWidth'(GhashLanes) - base_q;
  assign next_base  = base_q + base_q;
  assign round_last = hkey_mul_res_valid_i && (recv_q + 1'b1 == round_len);
  assign mul_take   = hkey_mul_valid_o && hkey_mul_ready_i;
  assign res_idx    = PowIdxWidth'(base_q + recv_q);
  assign x_idx      = PowIdxWidth'(base_q - 1'b1);
  assign h_idx      = PowIdxWidth'(issued_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HP_IDLE: begin
        if (start_i) begin
          state_d = HP_AES_REQ;
        end
      end
      HP_AES_REQ: begin
        if (hkey_aes_ready_i) begin
          state_d = HP_AES_WAIT;
        end
      end
      HP_AES_WAIT: begin
        if (hkey_aes_res_valid_i) begin
          state_d = (GhashLanes == 1) ? HP_DONE : HP_MUL;
        end
      end
      HP_MUL: begin
        if (round_last && (next_base >= CntWidth'(GhashLanes))) begin
          state_d = HP_DONE;
        end
      end
      HP_DONE: begin
        if (clear_i) begin
          state_d = HP_IDLE;
        end
      end
      default: state_d = HP_IDLE;
    endcase
  end

  // Round counters: the first round has base 1; a round ends with its last result
  always_comb begin
    base_d   = base_q;
    issued_d = issued_q + CntWidth'(mul_take);
    recv_d   = recv_q + CntWidth'(hkey_mul_res_valid_i);
    if (state_q != HP_MUL) begin
      base_d   = CntWidth'(1);
      issued_d = '0;
      recv_d   = '0;
    end else if (round_last) begin
      base_d   = next_base;
      issued_d = '0;
      recv_d   = '0;
    end
  end

  // Power registers: H from the AES slot, products from the multiplier, zero on clear
  always_comb begin
    hpow_load = '0;
    hpow_in   = hkey_mul_res_i;
    if (clear_i) begin
      hpow_load = '1;
      hpow_in   = '0;
    end else if ((state_q == HP_AES_WAIT) && hkey_aes_res_valid_i) begin
      hpow_load[0] = 1'b1;
      hpow_in      = hkey_aes_res_i;
    end else if ((state_q == HP_MUL) && hkey_mul_res_valid_i) begin
      hpow_load[res_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= HP_IDLE;
      base_q   <= CntWidth'(1);
      issued_q <= '0;
      recv_q   <= '0;
    end else begin
      state_q  <= state_d;
      base_q   <= base_d;
      issued_q <= issued_d;
      recv_q   <= recv_d;
    end
  end

  for (genvar i = 0; i < GhashLanes; i++) begin : g_pow
    logic pow_clk;
    logic [BlockBits-1:0] pow_q;

    jice_clk_gate u_pow_cg (
      .clk_i    (clk_i),
      .en_i     (hpow_load[i]),
      .test_en_i(test_en_i),
      .clk_o    (pow_clk)
    );

    always_ff @(posedge pow_clk) begin
      pow_q <= hpow_in;
    end

    assign hpow_q[i] = pow_q;
  end

  // Requests: E(K, 0^128); H^b * H^(issued + 1). The operands come from earlier rounds and stay
  // stable while a request waits.
  assign hkey_aes_valid_o    = (state_q == HP_AES_REQ);
  assign hkey_aes_o.blk      = '0;
  assign hkey_aes_o.key      = key_i;
  assign hkey_aes_o.key_size = key_size_i;

  assign hkey_mul_valid_o = (state_q == HP_MUL) && (issued_q < round_len);
  assign hkey_mul_o.x     = hpow_q[x_idx];
  assign hkey_mul_o.h     = hpow_q[h_idx];
  assign hkey_mul_o.raw   = 1'b1;
  assign hkey_mul_o.first = 1'b0;
  assign hkey_mul_o.last  = 1'b0;

  assign done_o = (state_q == HP_DONE);
  assign hpow_o = hpow_q;

  logic aes_wait;
  logic mul_wait;
  logic running;
  logic base_ok;

  assign aes_wait = hkey_aes_valid_o && !hkey_aes_ready_i;
  assign mul_wait = hkey_mul_valid_o && !hkey_mul_ready_i;
  assign running  = (state_q != HP_IDLE) && (state_q != HP_DONE);
  assign base_ok  = (base_q != '0) && (base_q < CntWidth'(GhashLanes)) &&
                    ((base_q & (base_q - 1'b1)) == '0);

  `JICE_ASSERT(StartIdle_A, start_i |-> state_q == HP_IDLE)
  `JICE_ASSERT(ClearDone_A, clear_i |-> (state_q == HP_DONE) || (state_q == HP_IDLE))
  `JICE_ASSERT(AesResExpected_A, hkey_aes_res_valid_i |-> state_q == HP_AES_WAIT)
  // A product returns only after its request: results never outnumber requests
  `JICE_ASSERT(MulResExpected_A,
               hkey_mul_res_valid_i |-> (state_q == HP_MUL) && (recv_q < issued_q))
  `JICE_ASSERT(AesStable_A, aes_wait |=> hkey_aes_valid_o && $stable(hkey_aes_o))
  `JICE_ASSERT(MulStable_A, mul_wait |=> hkey_mul_valid_o && $stable(hkey_mul_o))
  `JICE_ASSERT(KeyStable_A, running |=> $stable(key_i) && $stable(key_size_i))
  `JICE_ASSERT(BaseRange_A, (state_q == HP_MUL) |-> base_ok)
  `JICE_ASSERT(IssueRange_A,
               (state_q == HP_MUL) |-> (issued_q <= round_len) && (recv_q <= issued_q))

endmodule : jice_ctx_hpow
