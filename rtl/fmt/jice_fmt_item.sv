// Item generator of the formatter (data side): turns each job and its read blocks into crypto
// items, one item per cycle, with no gap between jobs.
//
// Normal job: J0 (ctr = J0, the job's key), AAD blocks, TEXT blocks (ctr = inc32 of the previous
// counter from inc32(J0)), LEN ([len(A)]_64 || [len(C)]_64 in bits, hash_last), and for a
// decryption TAG (expected tag). hash_first and hash_last frame the hash blocks (AAD, TEXT, LEN);
// the crypto core selects their powers. The job's H powers go out on hpow with the J0 item; the
// first hash item waits until they are taken. A job with a status other than ST_OK from the
// scheduler gives one END item (it has no reads and no output bytes). A job whose context holds
// no key (ST_NO_KEY) or whose context's usage policy forbids it (ST_POLICY) runs its full item
// sequence with that status and a zero key and zero powers, so that the write DMA receives every
// output byte it was told to expect; the crypto core writes zeros for items with an error status.
// The AES operand's key is zeroed once the job's last item is taken, the hpow register once the
// powers are taken: no copy stays behind its job. A read error sets ST_RD_ERR on the item that
// holds it and all later items of the job; the first error status of a job wins.
// Latency: an item leaves the output register one cycle after its inputs are present.
// Handshakes: valid/ready; item and hpow valid come from registers.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_fmt_types.svh"
module jice_fmt_item
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type fmt_job_t = `JICE_FMT_JOB_T(Cfg),
  localparam int unsigned GhashLanes = Cfg.GhashLanes,
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // head of the job FIFO
  input  logic                   head_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the queue is for the policy check of jice_fmt
  input  fmt_job_t               head_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   pop_o,
  // J0 of the head from the IV-hash sequencer
  input  logic                   iv_done_i,
  input  logic [127:0]           j0_i,
  input  logic                   iv_err_i,
  // context responses, one per job with status ST_OK
  input  logic                   ctx_valid_i,
  output logic                   ctx_ready_o,
  input  jice_ctx_t              ctx_i,
  input  logic                   ctx_policy_ok_i,  // the usage policy allows the head job
  // AAD, text and tag blocks
  input  logic                   blk_valid_i,
  output logic                   blk_ready_o,
  input  fmt_blk_t               blk_i,
  // items to the crypto core
  output logic                   item_valid_o,
  input  logic                   item_ready_i,
  output jice_item_t             item_o,
  output jice_aes_op_t           aes_op_o,
  // H powers, one set per data hash
  output logic                   hpow_valid_o,
  input  logic                   hpow_ready_i,
  output jice_hpow_t             hpow_o
);

  `JICE_STATIC_ASSERT(LanesCheck_A, (GhashLanes >= 1) && (GhashLanes <= 8),
                      "Cfg.GhashLanes must be 1..8")

  typedef enum logic [2:0] {
    PH_START,  // next item is the first of a job
    PH_AAD,
    PH_TEXT,
    PH_LEN,
    PH_TAG
  } phase_e;

  // Job state
  phase_e phase_d;
  phase_e phase_q;
  logic [JobTagWidth-1:0] job_q;
  logic verify_q;
  logic [4:0] tag_len_q;
  jice_status_e status_d;
  jice_status_e status_q;
  logic [LenWidth-1:0] aad_len_q;
  logic [LenWidth-1:0] text_len_q;
  logic [BlkNumWidth-1:0] aad_left_d;
  logic [BlkNumWidth-1:0] aad_left_q;
  logic [BlkNumWidth-1:0] text_left_d;
  logic [BlkNumWidth-1:0] text_left_q;
  logic [HashNumWidth-1:0] hash_left_d;
  logic [HashNumWidth-1:0] hash_left_q;
  logic first_d;  // no hash item of the job issued yet
  logic first_q;
  logic job_load;

  // Output registers
  jice_item_t item_d;
  jice_item_t item_q;
  jice_aes_op_t aes_op_d;
  jice_aes_op_t aes_op_q;
  logic aes_op_load;
  logic item_valid_d;
  logic item_valid_q;
  jice_hpow_t hpow_d;
  jice_hpow_t hpow_q;
  logic hpow_load;
  logic hpow_valid_d;
  logic hpow_valid_q;

  // Decisions of this cycle
  logic adv;
  logic hpow_free;
  logic hash_ok;
  logic start_end;  // END item of a job with a scheduler status
  logic start_j0;  // J0 item of a normal job
  logic emit;  // an item is loaded into the output register
  logic take;  // a block is consumed
  logic [127:0] j0;
  logic [127:0] len_blk;
  logic [BlkCntWidth-1:0] text_nbytes;
  logic blk_rd_err;
  jice_status_e status_cur;
  logic ctx_usable;
  jice_status_e ctx_status;

  assign adv       = !item_valid_q || item_ready_i;
  assign hpow_free = !hpow_valid_q || hpow_ready_i;
  // The first hash item of a job goes only once its H powers are taken (or taken this cycle)
  assign hash_ok   = !first_q || hpow_free;

  assign start_end   = (phase_q == PH_START) && adv && head_valid_i && iv_done_i &&
                       (head_i.status != ST_OK);
  // A context without a key takes the normal sequence with status ST_NO_KEY
  assign start_j0    = (phase_q == PH_START) && adv && head_valid_i && iv_done_i &&
                       (head_i.status == ST_OK) && ctx_valid_i && hpow_free;
  assign job_load    = start_j0;

  always_comb begin
    emit = 1'b0;
    unique case (phase_q)
      PH_START: emit = start_end || start_j0;
      PH_AAD, PH_TEXT: emit = adv && blk_valid_i && hash_ok;
      PH_LEN: emit = adv && hash_ok;
      PH_TAG: emit = adv && blk_valid_i;
      default: emit = 1'b0;
    endcase
  end

  always_comb begin
    take = 1'b0;
    unique case (phase_q)
      PH_AAD, PH_TEXT, PH_TAG: take = emit;
      default: take = 1'b0;
    endcase
  end

  assign pop_o       = start_end || start_j0;
  assign ctx_ready_o = start_j0;
  assign blk_ready_o = take;

  // Status of a normal job from its context: no key first, then the usage policy
  assign ctx_usable = ctx_i.installed && ctx_policy_ok_i;
  assign ctx_status = !ctx_i.installed ? ST_NO_KEY : (!ctx_policy_ok_i ? ST_POLICY :
                      (iv_err_i ? ST_RD_ERR : ST_OK));

  // J0 of the head: 96-bit IV || 0^31 || 1, else the IV hash
  assign j0 = (head_i.iv_len == IvLen96) ? (head_i.iv_blk | 128'h1) : j0_i;

  // Length block [len(A)]_64 || [len(C)]_64 in bits
  assign len_blk = {32'h0, 13'h0, aad_len_q, 3'b000, 32'h0, 13'h0, text_len_q, 3'b000};

  // Valid bytes of the current text block: 16, or the remainder on the last block
  assign text_nbytes = ((text_left_q == BlkNumWidth'(1)) && (text_len_q[3:0] != 4'h0)) ?
                       BlkCntWidth'(text_len_q[3:0]) : BlkCntWidth'(BlockBytes);


  assign blk_rd_err = take && blk_i.err;
  assign status_cur = ((status_q == ST_OK) && blk_rd_err) ? ST_RD_ERR : status_q;

  // Phase sequence
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_START: begin
        if (start_j0) begin
          if (head_i.aad_blks != '0) begin
            phase_d = PH_AAD;
          end else if (head_i.text_blks != '0) begin
            phase_d = PH_TEXT;
          end else begin
            phase_d = PH_LEN;
          end
        end
      end
      PH_AAD: begin
        if (emit && (aad_left_q == BlkNumWidth'(1))) begin
          phase_d = (text_left_q != '0) ? PH_TEXT : PH_LEN;
        end
      end
      PH_TEXT: begin
        if (emit && (text_left_q == BlkNumWidth'(1))) begin
          phase_d = PH_LEN;
        end
      end
      PH_LEN: begin
        if (emit) begin
          phase_d = verify_q ? PH_TAG : PH_START;
        end
      end
      PH_TAG: begin
        if (emit) begin
          phase_d = PH_START;
        end
      end
      default: phase_d = PH_START;
    endcase
  end

  // Block and hash counters
  always_comb begin
    aad_left_d  = aad_left_q;
    text_left_d = text_left_q;
    hash_left_d = hash_left_q;
    first_d     = first_q;
    status_d    = status_q;
    if (job_load) begin
      aad_left_d  = head_i.aad_blks;
      text_left_d = head_i.text_blks;
      hash_left_d = HashNumWidth'(head_i.aad_blks) + HashNumWidth'(head_i.text_blks) +
                    HashNumWidth'(1);
      first_d     = 1'b1;
      status_d    = ctx_status;
    end else if (emit) begin
      status_d = status_cur;
      if (phase_q == PH_AAD) begin
        aad_left_d = aad_left_q - 1'b1;
      end
      if (phase_q == PH_TEXT) begin
        text_left_d = text_left_q - 1'b1;
      end
      if ((phase_q == PH_AAD) || (phase_q == PH_TEXT) || (phase_q == PH_LEN)) begin
        hash_left_d = hash_left_q - 1'b1;
        first_d     = 1'b0;
      end
    end
  end

  // Item fields
  always_comb begin
    item_d = item_q;
    if (emit) begin
      item_d.job        = job_q;
      item_d.dir        = verify_q;
      item_d.tag_len    = tag_len_q;
      item_d.status     = status_cur;
      item_d.detail     = MAL_NONE;
      item_d.nbytes     = BlkCntWidth'(BlockBytes);
      item_d.hash_first = 1'b0;
      item_d.hash_last  = 1'b0;
      item_d.text_last  = 1'b0;
      item_d.job_last   = 1'b0;
      unique case (phase_q)
        PH_START: begin
          item_d.job     = head_i.job;
          item_d.dir     = head_i.verify;
          item_d.tag_len = head_i.tag_len;
          if (start_end) begin
            item_d.kind     = ITEM_END;
            item_d.status   = head_i.status;
            item_d.detail   = head_i.detail;
            item_d.job_last = 1'b1;
          end else begin
            item_d.kind   = ITEM_J0;
            item_d.status = ctx_status;
          end
        end
        PH_AAD: begin
          item_d.kind       = ITEM_AAD;
          item_d.data       = blk_i.data;
          item_d.nbytes     = blk_i.nbytes;
          item_d.hash_first = first_q;
        end
        PH_TEXT: begin
          item_d.kind       = ITEM_TEXT;
          item_d.data       = blk_i.data;
          item_d.nbytes     = text_nbytes;
          item_d.hash_first = first_q;
          item_d.text_last  = (text_left_q == BlkNumWidth'(1));
        end
        PH_LEN: begin
          item_d.kind       = ITEM_LEN;
          item_d.data       = len_blk;
          item_d.hash_first = first_q;
          item_d.hash_last  = 1'b1;
          item_d.job_last   = !verify_q;
        end
        default: begin
          item_d.kind     = ITEM_TAG;
          item_d.data     = blk_i.data;
          item_d.nbytes   = blk_i.nbytes;
          item_d.job_last = 1'b1;
        end
      endcase
    end
  end

  always_comb begin
    item_valid_d = item_valid_q;
    if (emit) begin
      item_valid_d = 1'b1;
    end else if (item_ready_i) begin
      item_valid_d = 1'b0;
    end
  end

  always_comb begin
    hpow_valid_d = hpow_valid_q;
    if (job_load) begin
      hpow_valid_d = 1'b1;
    end else if (hpow_ready_i) begin
      hpow_valid_d = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PH_START;
      item_valid_q <= 1'b0;
      hpow_valid_q <= 1'b0;
      aad_left_q   <= '0;
      text_left_q  <= '0;
      hash_left_q  <= '0;
      first_q      <= 1'b0;
      status_q     <= ST_OK;
    end else begin
      phase_q      <= phase_d;
      item_valid_q <= item_valid_d;
      hpow_valid_q <= hpow_valid_d;
      aad_left_q   <= aad_left_d;
      text_left_q  <= text_left_d;
      hash_left_q  <= hash_left_d;
      first_q      <= first_d;
      status_q     <= status_d;
    end
  end

  // Job registers, loaded with the J0 item
  always_ff @(posedge clk_i) begin
    if (job_load) begin
      job_q      <= head_i.job;
      verify_q   <= head_i.verify;
      tag_len_q  <= head_i.tag_len;
      aad_len_q  <= head_i.aad_len;
      text_len_q <= head_i.text_len;
    end
  end

  // H powers of the job: loaded with J0 (zero when the context is not usable), zeroed once taken
  always_comb begin
    hpow_load = job_load || (hpow_valid_q && hpow_ready_i);
    hpow_d    = '0;
    if (job_load && ctx_usable) begin
      hpow_d = ctx_i.hpow;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hpow_load) begin
      hpow_q <= hpow_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      item_q <= item_d;
    end
  end

  // AES operand: the counter changes with J0 and TEXT items, the key with J0 (zero when the
  // context is not usable); the key is zeroed when the job's last item is taken without a J0
  // behind it
  always_comb begin
    aes_op_d    = aes_op_q;
    aes_op_load = 1'b0;
    if (start_j0) begin
      aes_op_load       = 1'b1;
      aes_op_d.ctr      = j0;
      aes_op_d.key      = ctx_usable ? ctx_i.key : '0;
      aes_op_d.key_size = ctx_i.key_size;
    end else begin
      if (emit && (phase_q == PH_TEXT)) begin
        // inc32: the low 32 bits wrap, the upper 96 bits stay
        aes_op_load        = 1'b1;
        aes_op_d.ctr[31:0] = aes_op_q.ctr[31:0] + 32'd1;
      end
      if (item_valid_q && item_ready_i && item_q.job_last) begin
        aes_op_load  = 1'b1;
        aes_op_d.key = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aes_op_load) begin
      aes_op_q <= aes_op_d;
    end
  end

  assign item_valid_o = item_valid_q;
  assign item_o       = item_q;
  assign aes_op_o     = aes_op_q;
  assign hpow_valid_o = hpow_valid_q;
  assign hpow_o       = hpow_q;

  logic item_wait;
  logic hpow_wait;
  logic ctx_wait;
  logic blk_wait;
  logic take_data;
  jice_rd_client_e blk_client_exp;
  logic aad_last_exp;
  logic text_last_exp;

  assign item_wait      = item_valid_o && !item_ready_i;
  assign hpow_wait      = hpow_valid_o && !hpow_ready_i;
  assign ctx_wait       = ctx_valid_i && !ctx_ready_o;
  assign blk_wait       = blk_valid_i && !blk_ready_o;
  assign take_data      = take;
  assign blk_client_exp = (phase_q == PH_AAD) ? RD_AAD : (phase_q == PH_TEXT) ? RD_TEXT : RD_TAG;
  assign aad_last_exp   = (aad_left_q == BlkNumWidth'(1));
  assign text_last_exp  = (text_left_q == BlkNumWidth'(1));

  `JICE_ASSERT(ItemStable_A, item_wait |=> item_valid_o && $stable(item_o) && $stable(aes_op_o))
  `JICE_ASSERT(HpowStable_A, hpow_wait |=> hpow_valid_o && $stable(hpow_o))
  `JICE_ASSERT(CtxStable_A, ctx_wait |=> ctx_valid_i && $stable(ctx_i))
  `JICE_ASSERT(BlkStable_A, blk_wait |=> blk_valid_i && $stable(blk_i))
  `JICE_ASSERT(PopValid_A, pop_o |-> head_valid_i)
  `JICE_ASSERT(CtxTakenValid_A, ctx_ready_o |-> ctx_valid_i)
  `JICE_ASSERT(StartOneHot_A, $onehot0({start_end, start_j0}))
  `JICE_ASSERT(HashFirstAfterHpow_A, emit && item_d.hash_first |-> hpow_free)
  // A job without a key or forbidden by its context's policy gets no key and no H powers
  `JICE_ASSERT(NoKeyUnusable_A, start_j0 && !ctx_usable |=> (aes_op_q.key == '0) && (hpow_q == '0))
  // The read stream matches the job: client, tag, stream ends and byte counts
  `JICE_ASSERT(BlkClient_A, take_data |-> blk_i.client == blk_client_exp)
  `JICE_ASSERT(BlkUser_A, take_data |-> blk_i.user == UserWidth'(job_q))
  `JICE_ASSERT(AadLast_A, take && (phase_q == PH_AAD) |-> blk_i.last == aad_last_exp)
  `JICE_ASSERT(TextLast_A, take && (phase_q == PH_TEXT) |-> blk_i.last == text_last_exp)
  `JICE_ASSERT(TextBytes_A, take && (phase_q == PH_TEXT) |-> blk_i.nbytes == text_nbytes)
  `JICE_ASSERT(TagLast_A, take && (phase_q == PH_TAG) |-> blk_i.last)
  `JICE_ASSERT(TagBytes_A, take && (phase_q == PH_TAG) |-> blk_i.nbytes == 5'(tag_len_q))
  `JICE_ASSERT(LenIsLastHash_A, (phase_q == PH_LEN) |-> hash_left_q == HashNumWidth'(1))

endmodule : jice_fmt_item
