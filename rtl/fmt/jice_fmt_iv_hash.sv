// IV-hash sequencer of the formatter: takes each job from the job FIFO head with its context
// response, decides the job's status, sends the IV hash of IVs other than 96 bits (NIST SP
// 800-38D, section 7.1: J0 = GHASH_H(IV || 0^s || 0^64 || [len(IV)]_64)) into lent GHASH slots
// and pushes the prepared job (record and key material) to jice_fmt_prep.
//
// It works ahead of the item generator by up to the prepared-job buffer's depth, so several IV
// hashes are in the GHASH pipeline at once; their results return in slot order into the J0
// entries of jice_fmt_prep. Status: the scheduler's, else ST_CTX_ERR (uncorrectable error in the
// context word), ST_NO_KEY, ST_POLICY, then ST_RD_ERR for a read error on the IV stream. A job
// that may not use its context gets zero key material and its IV read stream is dropped.
// An AES-CMAC job has no IV: it is pushed at once with its last block's subkey in place of the H
// powers (NIST SP 800-38B, 6.1: L = E(K, 0^128) = H^1, K1 = dbl(L) for a complete last block,
// else K2 = dbl(K1); dbl(x) = (x << 1) XOR (0x87 if the msb of x is set)).
// Blocks: the IV (from the descriptor for up to 16 bytes, else from the RD_IV stream), then the
// length block; block i of n carries h = H^min(q, n - i) from the context response, which the
// store holds until the job is pushed. The lent-slot power register is zeroed once the slot is
// taken and, while idle, on key_purge_i.
// Latency: a job without an IV hash is pushed in the cycle it and its context response are
// present; a job with one n + 1 cycles later (n blocks through the output register).
// Handshakes: iv_hash valid/ready with a registered valid; blocks valid/ready; push with room only.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_fmt_types.svh"
module jice_fmt_iv_hash
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type fmt_job_t = `JICE_FMT_JOB_T(Cfg),
  localparam type fmt_prep_t = `JICE_FMT_PREP_T(Cfg),
  localparam type fmt_key_t = `JICE_FMT_KEY_T(Cfg),
  localparam int unsigned GhashLanes = Cfg.GhashLanes,
  localparam int unsigned PowWidth = jice_pow_width(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,    // clock gates open for scan
  input  logic         key_purge_i,  // clear the idle lent-slot power register
  // head of the job FIFO and its context response
  input  logic         head_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the queue is for the policy check of jice_fmt
  input  fmt_job_t     head_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         pop_o,
  input  logic         ctx_valid_i,
  output logic         ctx_ready_o,
  input  jice_ctx_t    ctx_i,
  input  logic         ctx_policy_ok_i,  // the usage policy allows the head job
  // RD_IV blocks
  input  logic         blk_valid_i,
  output logic         blk_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */  // the byte count is not needed: the IV length is known
  input  fmt_blk_t     blk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // lent GHASH slots of the IV hashes
  output logic         iv_hash_valid_o,
  input  logic         iv_hash_ready_i,
  output jice_ghlend_t iv_hash_o,
  // prepared jobs
  input  logic         prep_room_i,
  output logic         prep_push_o,
  output fmt_prep_t    prep_o,
  output fmt_key_t     prep_key_o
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

  typedef enum logic [1:0] {
    IVH_START,  // decide the head job: push it, or start its IV hash or its IV drop
    IVH_SEND,   // sending IV and length blocks
    IVH_DROP    // dropping the IV read stream of a job that may not use its context
  } iv_hash_state_e;

  iv_hash_state_e state_d;
  iv_hash_state_e state_q;
  logic [IvBlkNumWidth-1:0] left_d;  // blocks left, the length block included
  logic [IvBlkNumWidth-1:0] left_q;
  logic first_d;
  logic first_q;
  logic stream_d;  // IV blocks come from the read stream
  logic stream_q;
  logic err_d;  // read error on the IV stream
  logic err_q;

  // Decisions on the head job
  logic sched_end;  // status from the scheduler: one END item, no context
  logic iv_stream;
  logic usable;
  jice_status_e ctx_status;
  jice_status_e job_status;
  logic can_start;
  logic start_hash;
  logic start_drop;
  logic finish;

  assign sched_end = (head_i.status != ST_OK);
  assign iv_stream = (head_i.iv_len > IvLenInlineMax);
  // An uncorrectable error in the context word comes first: its control bits cannot be trusted
  assign usable    = !ctx_i.ecc_error && ctx_i.installed && ctx_policy_ok_i;
  always_comb begin
    ctx_status = ST_OK;
    if (ctx_i.ecc_error) begin
      ctx_status = ST_CTX_ERR;
    end else if (!ctx_i.installed) begin
      ctx_status = ST_NO_KEY;
    end else if (!ctx_policy_ok_i) begin
      ctx_status = ST_POLICY;
    end
  end

  always_comb begin
    job_status = ctx_status;
    if (sched_end) begin
      job_status = head_i.status;
    end else if ((ctx_status == ST_OK) && err_q) begin
      job_status = ST_RD_ERR;
    end
  end

  assign can_start  = (state_q == IVH_START) && head_valid_i && prep_room_i &&
                      (sched_end || ctx_valid_i);
  assign start_hash = can_start && !sched_end && usable && !head_i.cmac &&
                      (head_i.iv_len != IvLen96);
  assign start_drop = can_start && !sched_end && !usable && iv_stream;

  // Lent slot output
  logic iv_hash_valid_d;
  logic iv_hash_valid_q;
  logic out_free;
  logic len_blk;
  logic send;
  logic take;
  logic [PowWidth-1:0] pow;
  logic [LaneIdxWidth-1:0] lane;
  logic [127:0] len_data;

  assign out_free = !iv_hash_valid_q || iv_hash_ready_i;
  assign len_blk  = (left_q == IvBlkNumWidth'(1));
  assign send     = (state_q == IVH_SEND) && out_free && (len_blk || !stream_q || blk_valid_i);
  assign take     = ((state_q == IVH_SEND) && send && stream_q && !len_blk) ||
                    ((state_q == IVH_DROP) && blk_valid_i);

  assign blk_ready_o = ((state_q == IVH_SEND) && out_free && stream_q && !len_blk) ||
                       (state_q == IVH_DROP);

  assign pow      = fmt_pow(HashNumWidth'(left_q));
  assign lane     = LaneIdxWidth'(pow - 1'b1);
  assign len_data = {64'h0, 64'({head_i.iv_len, 3'b000})};  // len(A) = 0, len(IV) in bits

  // The job leaves for the prepared-job buffer with its context response
  assign finish = (can_start && !start_hash && !start_drop) || (send && len_blk) ||
                  (take && (state_q == IVH_DROP) && blk_i.last);

  assign pop_o       = finish;
  assign ctx_ready_o = finish && !sched_end;
  assign prep_push_o = finish;

  always_comb begin
    prep_o.job       = head_i.job;
    prep_o.verify    = head_i.verify;
    prep_o.tag_len   = head_i.tag_len;
    prep_o.status    = job_status;
    prep_o.detail    = head_i.detail;
    prep_o.sched_end = sched_end;
    prep_o.cmac      = head_i.cmac;
    prep_o.hashed    = (state_q == IVH_SEND);
    prep_o.iv_blk    = head_i.iv_blk;
    prep_o.aad_len   = head_i.aad_len;
    prep_o.text_len  = head_i.text_len;
    prep_o.aad_blks  = head_i.aad_blks;
    prep_o.text_blks = head_i.text_blks;
  end

  // CMAC subkeys from L = H^1 (block order: bit 127 is the most significant bit of the block)
  localparam logic [127:0] CmacR = 128'h87;

  function automatic logic [127:0] cmac_dbl(logic [127:0] x);
    return {x[126:0], 1'b0} ^ (x[127] ? CmacR : 128'h0);
  endfunction

  logic [127:0] cmac_k1;
  logic [127:0] cmac_k2;
  logic         cmac_complete;  // the last message block is a complete block: K1

  assign cmac_k1       = cmac_dbl(ctx_i.hpow[0]);
  assign cmac_k2       = cmac_dbl(cmac_k1);
  assign cmac_complete = (head_i.text_len != '0) && (head_i.text_len[3:0] == 4'h0);

  // Key material only for a job that may use its context
  always_comb begin
    prep_key_o = '0;
    if (!sched_end && usable) begin
      prep_key_o.key_size = ctx_i.key_size;
      prep_key_o.key      = ctx_i.key;
      if (head_i.cmac) begin
        prep_key_o.hpow[0] = cmac_complete ? cmac_k1 : cmac_k2;
      end else begin
        prep_key_o.hpow = ctx_i.hpow;
      end
    end
  end

  // Sequence
  always_comb begin
    state_d  = state_q;
    left_d   = left_q;
    first_d  = first_q;
    stream_d = stream_q;
    // The error flag belongs to the job in the sequencer: cleared as it leaves, so that a job
    // that starts and leaves in the next cycle (no IV stream) never takes it
    err_d    = finish ? 1'b0 : (err_q || (take && blk_i.err));
    unique case (state_q)
      IVH_START: begin
        err_d = 1'b0;
        if (start_hash) begin
          state_d  = IVH_SEND;
          first_d  = 1'b1;
          stream_d = iv_stream;
          if (iv_stream) begin
            left_d = IvBlkNumWidth'(fmt_blocks(LenWidth'(head_i.iv_len))) + 1'b1;
          end else begin
            left_d = IvBlkNumWidth'(2);
          end
        end else if (start_drop) begin
          state_d = IVH_DROP;
        end
      end
      IVH_SEND: begin
        if (send) begin
          left_d  = left_q - 1'b1;
          first_d = 1'b0;
          if (len_blk) begin
            state_d = IVH_START;
          end
        end
      end
      IVH_DROP: begin
        if (finish) begin
          state_d = IVH_START;
        end
      end
      default: state_d = IVH_START;
    endcase
  end

  // Lent-slot registers: the block and its flags, and its power h = H^min(q, blocks left). The
  // power is zeroed once the slot is taken, and on a key purge while no slot waits.
  logic [127:0] iv_hash_x_q;
  logic iv_hash_first_q;
  logic iv_hash_last_q;
  logic [127:0] iv_hash_x_d;
  logic [127:0] iv_hash_h_d;
  logic [127:0] iv_hash_h_q;
  logic iv_hash_h_en;
  logic iv_hash_x_clk;
  logic iv_hash_h_clk;

  always_comb begin
    iv_hash_x_d = head_i.iv_blk;
    if (len_blk) begin
      iv_hash_x_d = len_data;
    end else if (stream_q) begin
      iv_hash_x_d = blk_i.data;
    end
  end

  assign iv_hash_h_en = send || (iv_hash_valid_q && iv_hash_ready_i)
                        || (key_purge_i && !iv_hash_valid_q);
  assign iv_hash_h_d  = send ? ctx_i.hpow[lane] : '0;

  always_comb begin
    iv_hash_valid_d = iv_hash_valid_q;
    if (send) begin
      iv_hash_valid_d = 1'b1;
    end else if (iv_hash_ready_i) begin
      iv_hash_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= IVH_START;
      left_q      <= '0;
      first_q     <= 1'b0;
      stream_q    <= 1'b0;
      err_q       <= 1'b0;
      iv_hash_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      left_q      <= left_d;
      first_q     <= first_d;
      stream_q    <= stream_d;
      err_q       <= err_d;
      iv_hash_valid_q <= iv_hash_valid_d;
    end
  end

  jice_clk_gate u_iv_hash_x_cg (
    .clk_i    (clk_i),
    .en_i     (send),
    .test_en_i(test_en_i),
    .clk_o    (iv_hash_x_clk)
  );

  always_ff @(posedge iv_hash_x_clk) begin
    iv_hash_x_q     <= iv_hash_x_d;
    iv_hash_first_q <= first_q;
    iv_hash_last_q  <= len_blk;
  end

  jice_clk_gate u_iv_hash_h_cg (
    .clk_i    (clk_i),
    .en_i     (iv_hash_h_en),
    .test_en_i(test_en_i),
    .clk_o    (iv_hash_h_clk)
  );

  always_ff @(posedge iv_hash_h_clk) begin
    iv_hash_h_q <= iv_hash_h_d;
  end

  assign iv_hash_valid_o = iv_hash_valid_q;
  always_comb begin
    iv_hash_o.x     = iv_hash_x_q;
    iv_hash_o.h     = iv_hash_h_q;
    iv_hash_o.raw   = 1'b0;
    iv_hash_o.first = iv_hash_first_q;
    iv_hash_o.last  = iv_hash_last_q;
  end

  logic iv_hash_wait;
  logic sending;
  logic blk_ok;
  logic left_ok;

  assign iv_hash_wait = iv_hash_valid_o && !iv_hash_ready_i;
  assign sending  = (state_q != IVH_START);
  assign blk_ok   = (blk_i.client == RD_IV) && (blk_i.user == UserWidth'(head_i.job));
  assign left_ok  = (left_q >= IvBlkNumWidth'(1)) && (left_q <= IvBlkNumWidth'(5));

  `JICE_ASSERT(IvhStable_A, iv_hash_wait |=> iv_hash_valid_o && $stable(iv_hash_o))
  // The job and its context response stay at their heads until the job is pushed
  `JICE_ASSERT(HeldWhileSending_A, sending |-> ctx_valid_i && head_valid_i && !sched_end)
  `JICE_ASSERT(PushRoom_A, prep_push_o |-> prep_room_i)
  // A job that leaves from the start state read no IV stream: no read error can be its own
  `JICE_ASSERT(NoErrAtStart_A, (state_q == IVH_START) |-> !err_q)
  `JICE_ASSERT(BlkClient_A, take |-> blk_ok)
  // The IV stream ends on the last IV block (the one before the length block)
  `JICE_ASSERT(BlkLast_A,
               (state_q == IVH_SEND) && take |-> blk_i.last == (left_q == IvBlkNumWidth'(2)))
  `JICE_ASSERT(LeftRange_A, (state_q == IVH_SEND) |-> left_ok)
  // No key material leaves for a job that may not use its context
  `JICE_ASSERT(
    NoKeyUnusable_A,
    prep_push_o && (prep_o.status inside {ST_CTX_ERR, ST_NO_KEY, ST_POLICY}) |-> (prep_key_o == '0))
  // A CMAC job is never hashed: it leaves from the start state
  `JICE_ASSERT(CmacNotHashed_A, sending |-> !head_i.cmac)
  // A slot that was taken leaves no H power behind in the register
  `JICE_ASSERT(TakenSlotNoH_A, iv_hash_valid_q && iv_hash_ready_i && !send |=> iv_hash_o.h == '0)

endmodule : jice_fmt_iv_hash
