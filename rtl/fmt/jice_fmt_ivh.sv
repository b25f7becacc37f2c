// IV-hash sequencer of the formatter: J0 of IVs other than 96 bits (NIST SP 800-38D, section
// 7.1): J0 = GHASH_H(IV || 0^s || 0^64 || [len(IV)]_64), computed in lent GHASH slots.
//
// It works on the job at the head of the job FIFO while the item generator still streams the
// jobs before it, and uses the H powers of the head's context response (held by the context
// store until the item generator takes it). Blocks: the IV, from the descriptor (IVs of up to
// 16 bytes) or from the RD_IV read stream, then the length block; block i of n carries
// h = H^min(q, n - i). The result (ivh_res) becomes J0; done_o tells the item generator that
// the head's J0 is ready or that the head needs none (96-bit IV, job status not OK). For a
// context without a key, or whose usage policy forbids the job, the IV read stream is dropped.
// The H power of the lent-slot register is zeroed once the slot is taken. One IV hash is in
// flight at a time.
// Latency: 2 + n cycles plus the GHASH latency of the lent slot from a new head to done_o.
// Handshakes: ivh valid/ready with a registered valid; blocks valid/ready; result valid only.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_fmt_types.svh"
module jice_fmt_ivh
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type fmt_job_t = `JICE_FMT_JOB_T(Cfg),
  localparam int unsigned GhashLanes = Cfg.GhashLanes,
  localparam int unsigned PowWidth = jice_pow_width(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // head of the job FIFO and its context response
  input  logic         head_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the lengths and the key belong to the item generator
  input  fmt_job_t     head_i,
  input  logic         pop_i,
  input  logic         ctx_valid_i,
  input  jice_ctx_t    ctx_i,
  input  logic         ctx_policy_ok_i,  // the usage policy allows the head job
  // RD_IV blocks
  input  logic         blk_valid_i,
  output logic         blk_ready_o,
  input  fmt_blk_t     blk_i,  // the byte count is not needed: the IV length is known
  /* verilator lint_on UNUSEDSIGNAL */
  // lent GHASH slots and the IV hash
  output logic         ivh_valid_o,
  input  logic         ivh_ready_i,
  output jice_ghlend_t ivh_o,
  input  logic         ivh_res_valid_i,
  input  logic [127:0] ivh_res_i,
  // J0 of the head
  output logic         done_o,
  output logic [127:0] j0_o,
  output logic         err_o
);

  `JICE_STATIC_ASSERT(LanesCheck_A, (GhashLanes >= 1) && (GhashLanes <= 8),
                      "Cfg.GhashLanes must be 1..8")

  localparam int unsigned LaneIdxWidth = (GhashLanes > 1) ? $clog2(GhashLanes) : 1;

  // GHASH multiplier power of a block with n blocks left in its hash (itself included)
  function automatic logic [PowWidth-1:0] fmt_pow(logic [HashNumWidth-1:0] left);
    logic [PowWidth-1:0] p;
    if (left >= HashNumWidth'(GhashLanes)) begin
      p = PowWidth'(GhashLanes);
    end else begin
      p = left[PowWidth-1:0];
    end
    return p;
  endfunction

  typedef enum logic [2:0] {
    IVH_IDLE,  // no IV work started for the head
    IVH_SEND,  // sending IV and length blocks
    IVH_WAIT,  // waiting for the IV hash
    IVH_DROP,  // dropping the IV read stream of a job without a key
    IVH_DONE   // J0 of the head is ready
  } ivh_state_e;

  ivh_state_e state_d;
  ivh_state_e state_q;
  logic [IvBlkNumWidth-1:0] left_d;  // blocks left, the length block included
  logic [IvBlkNumWidth-1:0] left_q;
  logic first_d;
  logic first_q;
  logic stream_d;  // IV blocks come from the read stream
  logic stream_q;
  logic err_d;
  logic err_q;
  logic [127:0] j0_q;
  logic j0_load;

  jice_ghlend_t ivh_d;
  jice_ghlend_t ivh_q;
  logic ivh_load;
  logic ivh_valid_d;
  logic ivh_valid_q;

  logic head_work;
  logic out_free;
  logic len_blk;
  logic send;
  logic take;
  logic [PowWidth-1:0] pow;
  logic [LaneIdxWidth-1:0] lane;
  logic [127:0] len_data;

  // The head needs IV work once its context is known: every OK job without a 96-bit IV
  assign head_work = head_valid_i && (head_i.status == ST_OK) && (head_i.iv_len != IvLen96);
  assign out_free  = !ivh_valid_q || ivh_ready_i;
  assign len_blk   = (left_q == IvBlkNumWidth'(1));
  assign send      = (state_q == IVH_SEND) && out_free && (len_blk || !stream_q || blk_valid_i);
  assign take      = ((state_q == IVH_SEND) && send && stream_q && !len_blk) ||
                     ((state_q == IVH_DROP) && blk_valid_i);

  assign blk_ready_o = ((state_q == IVH_SEND) && out_free && stream_q && !len_blk) ||
                       (state_q == IVH_DROP);

  assign pow      = fmt_pow(HashNumWidth'(left_q));
  assign lane     = LaneIdxWidth'(pow - 1'b1);
  assign len_data = {64'h0, 54'h0, head_i.iv_len, 3'b000};

  // Sequence
  always_comb begin
    state_d  = state_q;
    left_d   = left_q;
    first_d  = first_q;
    stream_d = stream_q;
    err_d    = err_q || (take && blk_i.err);
    j0_load  = 1'b0;
    unique case (state_q)
      IVH_IDLE: begin
        if (head_work && ctx_valid_i) begin
          err_d    = 1'b0;
          first_d  = 1'b1;
          stream_d = (head_i.iv_len > IvLenInlineMax);
          if (ctx_i.installed && ctx_policy_ok_i) begin
            state_d = IVH_SEND;
            if (head_i.iv_len > IvLenInlineMax) begin
              left_d = IvBlkNumWidth'(fmt_blocks(LenWidth'(head_i.iv_len))) + 1'b1;
            end else begin
              left_d = IvBlkNumWidth'(2);
            end
          end else if (head_i.iv_len > IvLenInlineMax) begin
            state_d = IVH_DROP;
          end else begin
            state_d = IVH_DONE;
          end
        end
      end
      IVH_SEND: begin
        if (send) begin
          left_d  = left_q - 1'b1;
          first_d = 1'b0;
          if (len_blk) begin
            state_d = IVH_WAIT;
          end
        end
      end
      IVH_WAIT: begin
        if (ivh_res_valid_i) begin
          j0_load = 1'b1;
          state_d = IVH_DONE;
        end
      end
      IVH_DROP: begin
        if (take && blk_i.last) begin
          state_d = IVH_DONE;
        end
      end
      IVH_DONE: begin
        if (pop_i) begin
          state_d = IVH_IDLE;
        end
      end
      default: state_d = IVH_IDLE;
    endcase
  end

  // Lent slot: IV block or length block, h = H^min(q, blocks left); h is zeroed once taken
  always_comb begin
    ivh_d    = ivh_q;
    ivh_load = send;
    if (!send && ivh_valid_q && ivh_ready_i) begin
      ivh_load = 1'b1;
      ivh_d.h  = '0;
    end
    if (send) begin
      ivh_d.raw   = 1'b0;
      ivh_d.first = first_q;
      ivh_d.last  = len_blk;
      ivh_d.h     = ctx_i.hpow[lane];
      if (len_blk) begin
        ivh_d.x = len_data;
      end else if (stream_q) begin
        ivh_d.x = blk_i.data;
      end else begin
        ivh_d.x = head_i.iv_blk;
      end
    end
  end

  always_comb begin
    ivh_valid_d = ivh_valid_q;
    if (send) begin
      ivh_valid_d = 1'b1;
    end else if (ivh_ready_i) begin
      ivh_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= IVH_IDLE;
      left_q      <= '0;
      first_q     <= 1'b0;
      stream_q    <= 1'b0;
      err_q       <= 1'b0;
      ivh_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      left_q      <= left_d;
      first_q     <= first_d;
      stream_q    <= stream_d;
      err_q       <= err_d;
      ivh_valid_q <= ivh_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ivh_load) begin
      ivh_q <= ivh_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (j0_load) begin
      j0_q <= ivh_res_i;
    end
  end

  assign ivh_valid_o = ivh_valid_q;
  assign ivh_o       = ivh_q;
  assign done_o      = (state_q == IVH_DONE) ||
                       ((state_q == IVH_IDLE) && head_valid_i && !head_work);
  assign j0_o        = j0_q;
  assign err_o       = (state_q == IVH_DONE) && err_q;

  logic ivh_wait;
  logic sending;
  logic blk_ok;
  logic left_ok;

  assign ivh_wait = ivh_valid_o && !ivh_ready_i;
  assign sending  = (state_q == IVH_SEND);
  assign blk_ok   = (blk_i.client == RD_IV) && (blk_i.user == UserWidth'(head_i.job));
  assign left_ok  = (left_q >= IvBlkNumWidth'(1)) && (left_q <= IvBlkNumWidth'(5));

  `JICE_ASSERT(IvhStable_A, ivh_wait |=> ivh_valid_o && $stable(ivh_o))
  `JICE_ASSERT(ResOnlyWaiting_A, ivh_res_valid_i |-> state_q == IVH_WAIT)
  `JICE_ASSERT(PopOnlyDone_A, pop_i |-> done_o)
  `JICE_ASSERT(CtxHeldWhileSending_A, sending |-> ctx_valid_i && head_valid_i)
  `JICE_ASSERT(BlkClient_A, take |-> blk_ok)
  // The IV stream ends on the last IV block (the one before the length block)
  `JICE_ASSERT(BlkLast_A, sending && take |-> blk_i.last == (left_q == IvBlkNumWidth'(2)))
  `JICE_ASSERT(LeftRange_A, sending |-> left_ok)

endmodule : jice_fmt_ivh
