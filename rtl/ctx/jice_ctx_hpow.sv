// H-power unit of the context store: H = E(K, 0^128) through the lent AES slot, then
// H^(i+1) = H^i * H for i = 1..q-1 through the lent GHASH raw multiply (x * h), one product at
// a time because each needs the one before.
//
// start_i starts a computation with key_i and key_size_i, which stay stable until done_o.
// done_o stays high, with the powers on hpow_o, until clear_i, which zeroes the power registers
// (no H bits stay behind once they are written to the context RAM).
// Latency: one AES slot latency plus (q - 1) multiply latencies plus about 2q cycles.
// Handshakes: hk_aes and hk_mul valid/ready with registered valid and stable payload; the
// results have no ready and are expected only while waiting for them.
module jice_ctx_hpow
  import jice_cfg_pkg::*;
  import jice_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // control
  input  logic                 start_i,
  input  logic [KeyBits-1:0]   key_i,
  input  jice_key_size_e       key_size_i,
  input  logic                 clear_i,
  output logic                 done_o,
  output jice_hpow_t           hpow_o,
  // lent AES slot
  output logic                 hk_aes_valid_o,
  input  logic                 hk_aes_ready_i,
  output jice_aeslend_t        hk_aes_o,
  input  logic                 hk_aes_res_valid_i,
  input  logic [BlockBits-1:0] hk_aes_res_i,
  // lent GHASH raw multiply
  output logic                 hk_mul_valid_o,
  input  logic                 hk_mul_ready_i,
  output jice_ghlend_t         hk_mul_o,
  input  logic                 hk_mul_res_valid_i,
  input  logic [BlockBits-1:0] hk_mul_res_i
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(LanesCheck_A, (GhashLanes >= 1) && (GhashLanes <= 8),
                      "GhashLanes must be 1..8")

  localparam int unsigned PowIdxWidth = (GhashLanes > 1) ? $clog2(GhashLanes) : 1;

  typedef enum logic [2:0] {
    HP_IDLE,
    HP_AES_REQ,   // lent AES slot requested
    HP_AES_WAIT,  // waiting for E(K, 0^128)
    HP_MUL_REQ,   // raw multiply requested
    HP_MUL_WAIT,  // waiting for the product
    HP_DONE
  } hp_state_e;

  hp_state_e state_d, state_q;
  logic [PowIdxWidth-1:0] idx_d, idx_q;  // index of the power being computed (H^(idx+1))
  jice_hpow_t hpow_q;
  logic [GhashLanes-1:0] hpow_load;
  logic [BlockBits-1:0] hpow_in;
  logic last_pow;

  assign last_pow = (32'(idx_q) == GhashLanes - 1);

  always_comb begin
    state_d = state_q;
    idx_d   = idx_q;
    unique case (state_q)
      HP_IDLE: begin
        if (start_i) begin
          state_d = HP_AES_REQ;
          idx_d   = '0;
        end
      end
      HP_AES_REQ: begin
        if (hk_aes_ready_i) begin
          state_d = HP_AES_WAIT;
        end
      end
      HP_AES_WAIT: begin
        if (hk_aes_res_valid_i) begin
          state_d = (GhashLanes == 1) ? HP_DONE : HP_MUL_REQ;
          idx_d   = PowIdxWidth'(1);
        end
      end
      HP_MUL_REQ: begin
        if (hk_mul_ready_i) begin
          state_d = HP_MUL_WAIT;
        end
      end
      HP_MUL_WAIT: begin
        if (hk_mul_res_valid_i) begin
          if (last_pow) begin
            state_d = HP_DONE;
          end else begin
            state_d = HP_MUL_REQ;
            idx_d   = idx_q + 1'b1;
          end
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

  // Power registers: H from the AES slot, H^(idx+1) from the multiplier, zero on clear
  always_comb begin
    hpow_load = '0;
    hpow_in   = hk_mul_res_i;
    if (clear_i) begin
      hpow_load = '1;
      hpow_in   = '0;
    end else if ((state_q == HP_AES_WAIT) && hk_aes_res_valid_i) begin
      hpow_load[0] = 1'b1;
      hpow_in      = hk_aes_res_i;
    end else if ((state_q == HP_MUL_WAIT) && hk_mul_res_valid_i) begin
      hpow_load[idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HP_IDLE;
      idx_q   <= '0;
    end else begin
      state_q <= state_d;
      idx_q   <= idx_d;
    end
  end

  for (genvar i = 0; i < GhashLanes; i++) begin : g_pow
    always_ff @(posedge clk_i) begin
      if (hpow_load[i]) begin
        hpow_q[i] <= hpow_in;
      end
    end
  end

  // Requests: E(K, 0^128); H^idx * H
  assign hk_aes_valid_o    = (state_q == HP_AES_REQ);
  assign hk_aes_o.blk      = '0;
  assign hk_aes_o.key      = key_i;
  assign hk_aes_o.key_size = key_size_i;

  assign hk_mul_valid_o = (state_q == HP_MUL_REQ);
  assign hk_mul_o.x     = hpow_q[idx_q-1'b1];
  assign hk_mul_o.h     = hpow_q[0];
  assign hk_mul_o.raw   = 1'b1;
  assign hk_mul_o.first = 1'b0;
  assign hk_mul_o.last  = 1'b0;

  assign done_o = (state_q == HP_DONE);
  assign hpow_o = hpow_q;

  logic aes_wait, mul_wait, running, multiplying;

  assign aes_wait    = hk_aes_valid_o && !hk_aes_ready_i;
  assign mul_wait    = hk_mul_valid_o && !hk_mul_ready_i;
  assign running     = (state_q != HP_IDLE) && (state_q != HP_DONE);
  assign multiplying = (state_q == HP_MUL_REQ) || (state_q == HP_MUL_WAIT);

  `JICE_ASSERT(StartIdle_A, start_i |-> state_q == HP_IDLE)
  `JICE_ASSERT(ClearDone_A, clear_i |-> (state_q == HP_DONE) || (state_q == HP_IDLE))
  `JICE_ASSERT(AesResExpected_A, hk_aes_res_valid_i |-> state_q == HP_AES_WAIT)
  `JICE_ASSERT(MulResExpected_A, hk_mul_res_valid_i |-> state_q == HP_MUL_WAIT)
  `JICE_ASSERT(AesStable_A, aes_wait |=> hk_aes_valid_o && $stable(hk_aes_o))
  `JICE_ASSERT(MulStable_A, mul_wait |=> hk_mul_valid_o && $stable(hk_mul_o))
  `JICE_ASSERT(KeyStable_A, running |=> $stable(key_i) && $stable(key_size_i))
  `JICE_ASSERT(IdxRange_A, multiplying |-> (idx_q != '0) && (32'(idx_q) < GhashLanes))

endmodule : jice_ctx_hpow
