// Context store: key-load port (install, zeroize one, zeroize all), install interlock and the
// formatter's context reads, on one single-port RAM (jice_ctx_ram, layout in jice_ctx_pkg),
// with the H-power unit (jice_ctx_hpow).
//
// Key-load requests run one at a time; responses in request order. Install: the request is
// checked (context below NumContexts, key size built); reads of the context are held; H and its
// powers are computed through the lent slots while the context's jobs drain (ctx_busy_i low,
// sampled once no response of the context has been inside the store for BusyLatency - 1
// cycles, so the formatter's registered answer covers every response it took); one write stores
// key, powers and the installed flag; the hold ends and KLR_OK is returned. Zeroize one: one
// zero write. Zeroize all, and the sweep after reset: one zero write per cycle for every
// context, context reads blocked meanwhile. Key and power working registers are zeroed after use.
// Latency: install one AES latency + (q-1) multiply latencies + about 2q cycles, or the drain
// if longer; zeroize one 2 cycles; zeroize all NumContexts + 1 cycles. Context reads: response
// 2 cycles after the request, one per cycle.
// Handshakes: valid/ready on kl_req, kl_rsp, ctx_req, ctx_rsp, hk_aes, hk_mul.
module jice_ctx
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
#(
  // Cycles from a context response transfer to the first ctx_busy_i value that covers it
  // (jice_fmt: 2, its use register and its registered compare)
  parameter int unsigned BusyLatency = 2
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // key-load port
  input  logic                   kl_req_valid_i,
  output logic                   kl_req_ready_o,
  input  jice_kl_req_t           kl_req_i,
  output logic                   kl_rsp_valid_o,
  input  logic                   kl_rsp_ready_i,
  output jice_kl_rsp_t           kl_rsp_o,
  // context reads of the formatter
  input  logic                   ctx_req_valid_i,
  output logic                   ctx_req_ready_o,
  input  logic [CtxIdxWidth-1:0] ctx_req_i,
  output logic                   ctx_rsp_valid_o,
  input  logic                   ctx_rsp_ready_i,
  output jice_ctx_t              ctx_rsp_o,
  // context-in-use query (install interlock)
  output logic [CtxIdxWidth-1:0] ctx_busy_query_o,
  input  logic                   ctx_busy_i,
  // lent AES slot
  output logic                   hk_aes_valid_o,
  input  logic                   hk_aes_ready_i,
  output jice_aeslend_t          hk_aes_o,
  input  logic                   hk_aes_res_valid_i,
  input  logic [127:0]           hk_aes_res_i,
  // lent GHASH raw multiply
  output logic                   hk_mul_valid_o,
  input  logic                   hk_mul_ready_i,
  output jice_ghlend_t           hk_mul_o,
  input  logic                   hk_mul_res_valid_i,
  input  logic [127:0]           hk_mul_res_i,
  // a key-load operation or the reset sweep is running
  output logic                   kl_busy_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 2) && (NumContexts <= 256),
                      "NumContexts must be 2..256")
  `JICE_STATIC_ASSERT(KeySizesCheck_A, AesKeySizes != 3'b000, "AesKeySizes must not be empty")

  `JICE_STATIC_ASSERT(BusyLatencyCheck_A, (BusyLatency >= 1) && (BusyLatency <= 4),
                      "BusyLatency must be 1..4")

  // Cycles without a response of the held context inside the store before ctx_busy_i is
  // sampled: a response that left at t is covered by ctx_busy_i from t + BusyLatency, and the
  // first sample comes SettleCycles + 1 cycles after t
  localparam int unsigned SettleCycles = BusyLatency - 1;

  typedef enum logic [2:0] {
    CS_INIT,      // zero sweep after reset
    CS_IDLE,
    CS_INSTALL,   // reads held, powers computed, jobs of the context draining
    CS_WRITE,     // install write
    CS_ZERO_ONE,  // one zero write
    CS_ZERO_ALL   // zero sweep
  } cs_state_e;

  cs_state_e state_d, state_q;

  // Request being served
  logic [CtxIdxWidth-1:0] ctx_q;
  jice_key_size_e key_size_q;
  logic [KeyBits-1:0] key_d, key_q;
  logic key_load;

  // Sweep address, settle counter and drain flag of the interlock
  logic [CtxIdxWidth-1:0] sweep_d, sweep_q;
  logic [1:0] settle_d, settle_q;
  logic drained_d, drained_q;

  // Response register
  jice_kl_rsp_t rsp_d, rsp_q;
  logic rsp_valid_d, rsp_valid_q;

  // Request checks
  logic req_take;
  logic ctx_ok;
  logic size_ok;
  logic [KeyBits-1:0] key_masked;

  // RAM port
  logic pend;
  logic wr_valid;
  logic [CtxIdxWidth-1:0] wr_ctx;
  ctx_word_t wr_data;
  logic hold_valid;
  logic block;

  // H-power unit
  logic hp_start;
  logic hp_clear;
  logic hp_done;
  jice_hpow_t hp_pow;

  assign kl_req_ready_o = (state_q == CS_IDLE) && !rsp_valid_q;
  assign req_take       = kl_req_valid_i && kl_req_ready_o;

  assign ctx_ok  = ({1'b0, kl_req_i.ctx} < (CtxWidth + 1)'(NumContexts));
  assign size_ok = (kl_req_i.key_size != 2'd3) && AesKeySizes[kl_req_i.key_size];

  // Key bits that the key size does not use are stored as zero
  always_comb begin
    key_masked = kl_req_i.key;
    unique case (kl_req_i.key_size)
      KEY_128: key_masked[127:0] = '0;
      KEY_192: key_masked[63:0] = '0;
      default: key_masked = kl_req_i.key;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Operation sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d     = state_q;
    rsp_d       = rsp_q;  // loaded only with req_take
    rsp_valid_d = rsp_valid_q && !kl_rsp_ready_i;
    hp_start    = 1'b0;
    hp_clear    = 1'b0;
    unique case (state_q)
      CS_INIT: begin
        if (32'(sweep_q) == NumContexts - 1) begin
          state_d = CS_IDLE;
        end
      end
      CS_IDLE: begin
        if (req_take) begin
          rsp_d.op     = kl_req_i.op;
          rsp_d.ctx    = kl_req_i.ctx;
          rsp_d.status = KLR_OK;
          unique case (kl_req_i.op)
            KL_INSTALL: begin
              if (!ctx_ok) begin
                rsp_d.status = KLR_BAD_CTX;
                rsp_valid_d  = 1'b1;
              end else if (!size_ok) begin
                rsp_d.status = KLR_BAD_SIZE;
                rsp_valid_d  = 1'b1;
              end else begin
                state_d  = CS_INSTALL;
                hp_start = 1'b1;
              end
            end
            KL_ZERO_ONE: begin
              if (!ctx_ok) begin
                rsp_d.status = KLR_BAD_CTX;
                rsp_valid_d  = 1'b1;
              end else begin
                state_d = CS_ZERO_ONE;
              end
            end
            KL_ZERO_ALL: begin
              state_d = CS_ZERO_ALL;
            end
            default: begin
              rsp_d.status = KLR_BAD_OP;
              rsp_valid_d  = 1'b1;
            end
          endcase
        end
      end
      CS_INSTALL: begin
        if (hp_done && drained_q) begin
          state_d = CS_WRITE;
        end
      end
      CS_WRITE: begin
        hp_clear    = 1'b1;
        rsp_valid_d = 1'b1;
        state_d     = CS_IDLE;
      end
      CS_ZERO_ONE: begin
        rsp_valid_d = 1'b1;
        state_d     = CS_IDLE;
      end
      CS_ZERO_ALL: begin
        if (32'(sweep_q) == NumContexts - 1) begin
          rsp_valid_d = 1'b1;
          state_d     = CS_IDLE;
        end
      end
      default: state_d = CS_IDLE;
    endcase
  end

  // Key working register: loaded for an install, zeroed with the install write
  always_comb begin
    key_load = 1'b0;
    key_d    = key_q;
    if (req_take && (kl_req_i.op == KL_INSTALL) && ctx_ok && size_ok) begin
      key_load = 1'b1;
      key_d    = key_masked;
    end else if (state_q == CS_WRITE) begin
      key_load = 1'b1;
      key_d    = '0;
    end
  end

  // Sweep address of the reset sweep and of zeroize all
  always_comb begin
    sweep_d = sweep_q;
    if ((state_q == CS_INIT) || (state_q == CS_ZERO_ALL)) begin
      sweep_d = sweep_q + 1'b1;
    end else if (state_q == CS_IDLE) begin
      sweep_d = '0;
    end
  end

  // Install interlock: the context's jobs have drained once no response of the context has been
  // inside the store for SettleCycles cycles and the formatter reports the context unused. No
  // new job can take the context afterwards (its reads are held), so the flag stays set.
  always_comb begin
    settle_d  = settle_q;
    drained_d = drained_q;
    if (state_q != CS_INSTALL) begin
      settle_d  = '0;
      drained_d = 1'b0;
    end else if (pend) begin
      settle_d = '0;
    end else if (32'(settle_q) < SettleCycles) begin
      settle_d = settle_q + 1'b1;
    end else if (!ctx_busy_i) begin
      drained_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CS_INIT;
      sweep_q     <= '0;
      settle_q    <= '0;
      drained_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      sweep_q     <= sweep_d;
      settle_q    <= settle_d;
      drained_q   <= drained_d;
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      ctx_q      <= kl_req_i.ctx[CtxIdxWidth-1:0];
      key_size_q <= kl_req_i.key_size;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_load) begin
      key_q <= key_d;
    end
  end

  // The response is prepared when the request is taken; status KLR_OK unless a check failed
  always_ff @(posedge clk_i) begin
    if (req_take) begin
      rsp_q <= rsp_d;
    end
  end

  assign kl_rsp_valid_o = rsp_valid_q;
  assign kl_rsp_o       = rsp_q;
  assign kl_busy_o      = (state_q != CS_IDLE);

  // ---------------------------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------------------------
  assign hold_valid = (state_q == CS_INSTALL) || (state_q == CS_WRITE);
  assign block      = (state_q == CS_INIT) || (state_q == CS_ZERO_ALL);
  assign wr_valid   = (state_q == CS_INIT) || (state_q == CS_ZERO_ALL) ||
                      (state_q == CS_ZERO_ONE) || (state_q == CS_WRITE);
  assign wr_ctx     = block ? sweep_q : ctx_q;
  assign wr_data    = (state_q == CS_WRITE) ? ctx_pack(key_size_q, key_q, hp_pow) : '0;

  assign ctx_busy_query_o = ctx_q;

  jice_ctx_ram u_ram (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_valid_i  (ctx_req_valid_i),
    .rd_ready_o  (ctx_req_ready_o),
    .rd_ctx_i    (ctx_req_i),
    .hold_valid_i(hold_valid),
    .hold_ctx_i  (ctx_q),
    .block_i     (block),
    .pend_o      (pend),
    .wr_valid_i  (wr_valid),
    .wr_ctx_i    (wr_ctx),
    .wr_data_i   (wr_data),
    .rsp_valid_o (ctx_rsp_valid_o),
    .rsp_ready_i (ctx_rsp_ready_i),
    .rsp_o       (ctx_rsp_o)
  );

  // ---------------------------------------------------------------------------------------------
  // H powers
  // ---------------------------------------------------------------------------------------------
  jice_ctx_hpow u_hpow (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (hp_start),
    .key_i             (key_q),
    .key_size_i        (key_size_q),
    .clear_i           (hp_clear),
    .done_o            (hp_done),
    .hpow_o            (hp_pow),
    .hk_aes_valid_o    (hk_aes_valid_o),
    .hk_aes_ready_i    (hk_aes_ready_i),
    .hk_aes_o          (hk_aes_o),
    .hk_aes_res_valid_i(hk_aes_res_valid_i),
    .hk_aes_res_i      (hk_aes_res_i),
    .hk_mul_valid_o    (hk_mul_valid_o),
    .hk_mul_ready_i    (hk_mul_ready_i),
    .hk_mul_o          (hk_mul_o),
    .hk_mul_res_valid_i(hk_mul_res_valid_i),
    .hk_mul_res_i      (hk_mul_res_i)
  );

  logic kl_req_wait, kl_rsp_wait, ctx_req_wait;

  assign kl_req_wait  = kl_req_valid_i && !kl_req_ready_o;
  assign kl_rsp_wait  = kl_rsp_valid_o && !kl_rsp_ready_i;
  assign ctx_req_wait = ctx_req_valid_i && !ctx_req_ready_o;

  `JICE_ASSERT(KlReqStable_A, kl_req_wait |=> kl_req_valid_i && $stable(kl_req_i))
  `JICE_ASSERT(KlRspStable_A, kl_rsp_wait |=> kl_rsp_valid_o && $stable(kl_rsp_o))
  `JICE_ASSERT(CtxReqStable_A, ctx_req_wait |=> ctx_req_valid_i && $stable(ctx_req_i))
  `JICE_ASSERT(InstallWriteDrained_A, (state_q == CS_WRITE) |-> hp_done && $past(drained_q))
  `JICE_ASSERT(ReadsNotServedInSweep_A, block |-> !ctx_req_ready_o)
  `JICE_ASSERT(SweepRange_A, block |-> 32'(sweep_q) < NumContexts)
  `JICE_ASSERT(QueryStable_A, hold_valid && $past(hold_valid) |-> $stable(ctx_busy_query_o))
  `JICE_ASSERT(OneRequestAtATime_A, kl_busy_o || kl_rsp_valid_o |-> !kl_req_ready_o)

endmodule : jice_ctx
