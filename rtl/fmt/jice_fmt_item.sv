// Item generator of the formatter (data side): turns each prepared job and its read blocks into
// crypto items, one item per cycle, with no gap between jobs.
//
// Normal job: J0 (ctr = J0, the job's key), AAD blocks, TEXT blocks (ctr = inc32 of the previous
// counter from inc32(J0)), LEN ([len(A)]_64 || [len(C)]_64 in bits, hash_last), and for a
// decryption TAG (expected tag). hash_first and hash_last frame the hash blocks (AAD, TEXT, LEN);
// the crypto core selects their powers. The job's H powers go out on hpow with the J0 item; the
// first hash item waits until they are taken. A job with a status other than ST_OK from the
// scheduler gives one END item (it has no reads and no output bytes). A job that may not use its
// context (ST_CTX_ERR, ST_NO_KEY, ST_POLICY, decided by jice_fmt_iv_hash) runs its full item
// sequence with that status and zero key material, so that the write DMA receives every output
// byte it was told to expect; the crypto core writes zeros for items with an error status.
// AES-CMAC job: a CMAC item per message block (one if empty), hash_first on the first, hash_last
// on the last, XORed with K1 (complete) or padded with 10* and XORed with K2 (subkey from hpow[0]
// of the key material, held in the subkey register); then TAG for a verify. No H powers.
// The AES operand (key, counter, subkey) is zeroed once the job's last item is taken, the hpow
// register once the powers are taken, and both, while idle, on key_purge_i. A read error sets
// ST_RD_ERR on the item that holds it and all later items of the job.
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
  localparam type fmt_prep_t = `JICE_FMT_PREP_T(Cfg),
  localparam type fmt_key_t = `JICE_FMT_KEY_T(Cfg),
  localparam int unsigned GhashLanes = Cfg.GhashLanes,
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,    // clock gates open for scan
  input  logic                   key_purge_i,  // clear the idle key, counter and H registers
  // prepared jobs and the J0 of the hashed ones
  input  logic                   head_valid_i,
  input  fmt_prep_t              head_i,
  input  fmt_key_t               head_key_i,
  input  logic                   j0_valid_i,
  input  logic [127:0]           j0_i,
  output logic                   pop_o,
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
  output logic [JobTagWidth-1:0] hpow_job_o,   // job tag of the set (the core's table index)
  output jice_hpow_t             hpow_o
);

  `JICE_STATIC_ASSERT(LanesCheck_A, (GhashLanes >= 1) && (GhashLanes <= 8),
                      "Cfg.GhashLanes must be 1..8")

  typedef enum logic [2:0] {
    PH_START,  // next item is the first of a job
    PH_AAD,
    PH_TEXT,
    PH_LEN,
    PH_TAG,
    PH_CMAC  // CMAC message blocks after the first
  } phase_e;

  // Job state
  phase_e phase_d;
  phase_e phase_q;
  logic [JobTagWidth-1:0] job_q;
  logic verify_q;
  logic [TagLenWidth-1:0] tag_len_q;
  jice_status_e status_d;
  jice_status_e status_q;
  logic [LenWidth-1:0] aad_len_q;
  logic [LenWidth-1:0] text_len_q;
  logic [BlkNumWidth-1:0] aad_left_d;
  logic [BlkNumWidth-1:0] aad_left_q;
  logic [BlkNumWidth-1:0] text_left_d;
  logic [BlkNumWidth-1:0] text_left_q;
  logic first_d;  // no hash item of the job issued yet
  logic first_q;
  logic job_load;

  // Output registers
  jice_item_t item_d;
  jice_item_t item_q;
  logic [127:0] ctr_d;
  logic [127:0] ctr_q;
  logic ctr_en;
  logic [255:0] key_d;
  logic [255:0] key_q;
  jice_key_size_e key_size_d;
  jice_key_size_e key_size_q;
  logic key_en;
  logic key_clear;  // the job's last item is taken and no J0 loads another key
  logic key_idle;  // no item of a job holds the key
  logic item_valid_d;
  logic item_valid_q;
  jice_hpow_t hpow_d;
  jice_hpow_t hpow_q;
  logic hpow_en;
  logic hpow_valid_d;
  logic hpow_valid_q;

  // Decisions of this cycle
  logic adv;
  logic hpow_free;
  logic hash_ok;
  logic start_end;  // END item of a job with a scheduler status
  logic start_j0;  // J0 item of a normal job
  logic start_cmac;  // first CMAC item of a CMAC job
  logic head_msg_blk;  // the head CMAC job's first item takes a message block
  logic cmac_last;  // the CMAC item of this cycle is the message's last block
  logic [3:0] cmac_len_lo;  // message length mod 16 of the CMAC job of this cycle
  logic cmac_empty;  // the empty message
  logic [127:0] cmac_subkey;  // K1 or K2 for the last block of this cycle's CMAC job
  logic [127:0] cmac_data;  // the CMAC item's block: the message block, the last one finished
  logic [BlkCntWidth-1:0] cmac_nbytes;
  logic [127:0] subkey_d;
  logic [127:0] subkey_q;
  jice_status_e status_base;  // the status of the item's job before this cycle's block
  logic emit;  // an item is loaded into the output register
  logic take;  // a block is consumed
  logic [127:0] j0;
  logic [127:0] len_blk;
  logic [BlkCntWidth-1:0] text_nbytes;
  logic blk_rd_err;
  jice_status_e status_cur;
  logic j0_ready;

  assign adv       = !item_valid_q || item_ready_i;
  assign hpow_free = !hpow_valid_q || hpow_ready_i;
  // The first hash item of a job goes only once its H powers are taken (or taken this cycle)
  assign hash_ok   = !first_q || hpow_free;

  // J0 of a hashed job waits in the J0 entries of jice_fmt_prep
  assign j0_ready    = !head_i.hashed || j0_valid_i;
  assign start_end   = (phase_q == PH_START) && adv && head_valid_i && head_i.sched_end;
  // A job that may not use its context takes the normal sequence with its error status
  assign start_j0    = (phase_q == PH_START) && adv && head_valid_i && !head_i.sched_end &&
                       !head_i.cmac && j0_ready && hpow_free;
  // A CMAC job needs neither J0 nor H powers: its first item goes with its first message block
  // (none for the empty message)
  assign head_msg_blk = (head_i.text_blks != '0);
  assign start_cmac   = (phase_q == PH_START) && adv && head_valid_i && !head_i.sched_end &&
                        head_i.cmac && (!head_msg_blk || blk_valid_i);
  assign job_load     = start_j0 || start_cmac;

  always_comb begin
    emit = 1'b0;
    unique case (phase_q)
      PH_START: emit = start_end || start_j0 || start_cmac;
      PH_AAD, PH_TEXT: emit = adv && blk_valid_i && hash_ok;
      PH_CMAC: emit = adv && blk_valid_i;
      PH_LEN: emit = adv && hash_ok;
      PH_TAG: emit = adv && blk_valid_i;
      default: emit = 1'b0;
    endcase
  end

  always_comb begin
    take = 1'b0;
    unique case (phase_q)
      PH_AAD, PH_TEXT, PH_TAG, PH_CMAC: take = emit;
      PH_START: take = start_cmac && head_msg_blk;
      default: take = 1'b0;
    endcase
  end

  assign pop_o       = start_end || start_j0 || start_cmac;
  assign blk_ready_o = take;

  // J0 of the head: the IV hash, else 96-bit IV || 0^31 || 1 (a job without an IV hash and a
  // usable context has a 96-bit IV; for the others the counter does not matter)
  assign j0 = head_i.hashed ? j0_i : (head_i.iv_blk | 128'h1);

  // Length block [len(A)]_64 || [len(C)]_64 in bits
  assign len_blk = {32'h0, 13'h0, aad_len_q, 3'b000, 32'h0, 13'h0, text_len_q, 3'b000};

  // Valid bytes of the current text block: 16, or the remainder on the last block
  assign text_nbytes = ((text_left_q == BlkNumWidth'(1)) && (text_len_q[3:0] != 4'h0)) ?
                       BlkCntWidth'(text_len_q[3:0]) : BlkCntWidth'(BlockBytes);

  assign blk_rd_err  = take && blk_i.err;
  assign status_base = (phase_q == PH_START) ? head_i.status : status_q;
  assign status_cur  = ((status_base == ST_OK) && blk_rd_err) ? ST_RD_ERR : status_base;

  // CMAC last block (NIST SP 800-38B, section 6.2): a complete block XORed with K1, else the
  // message bytes, the byte 0x80 and zeros (the block is zero past its bytes) XORed with K2
  function automatic logic [127:0] cmac_pad(logic [3:0] nbytes);
    logic [127:0] p;
    p = '0;
    for (int unsigned i = 0; i < BlockBytes; i++) begin
      if (4'(i) == nbytes) begin
        p[127-8*i-:8] = 8'h80;
      end
    end
    return p;
  endfunction

  assign cmac_len_lo = (phase_q == PH_START) ? head_i.text_len[3:0] : text_len_q[3:0];
  assign cmac_empty  = (phase_q == PH_START) && !head_msg_blk;
  assign cmac_last   = (phase_q == PH_START) ? (head_i.text_blks <= BlkNumWidth'(1)) :
                       (text_left_q == BlkNumWidth'(1));
  assign cmac_subkey = (phase_q == PH_START) ? head_key_i.hpow[0] : subkey_q;

  always_comb begin
    cmac_data   = cmac_empty ? '0 : blk_i.data;
    cmac_nbytes = cmac_empty ? '0 : BlkCntWidth'(BlockBytes);
    if (cmac_last) begin
      if (!cmac_empty && (cmac_len_lo == 4'h0)) begin
        cmac_data = cmac_data ^ cmac_subkey;
      end else begin
        cmac_data   = (cmac_data | cmac_pad(cmac_len_lo)) ^ cmac_subkey;
        cmac_nbytes = BlkCntWidth'(cmac_len_lo);
      end
    end
  end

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
        end else if (start_cmac) begin
          if (!cmac_last) begin
            phase_d = PH_CMAC;
          end else if (head_i.verify) begin
            phase_d = PH_TAG;
          end
        end
      end
      PH_CMAC: begin
        if (emit && cmac_last) begin
          phase_d = verify_q ? PH_TAG : PH_START;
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

  // Block counters
  always_comb begin
    aad_left_d  = aad_left_q;
    text_left_d = text_left_q;
    first_d     = first_q;
    status_d    = status_q;
    if (start_j0) begin
      aad_left_d  = head_i.aad_blks;
      text_left_d = head_i.text_blks;
      first_d     = 1'b1;
      status_d    = head_i.status;
    end else if (start_cmac) begin
      // the first message block leaves with the first item
      aad_left_d  = '0;
      text_left_d = head_msg_blk ? (head_i.text_blks - 1'b1) : '0;
      first_d     = 1'b0;
      status_d    = status_cur;
    end else if (emit) begin
      status_d = status_cur;
      if (phase_q == PH_AAD) begin
        aad_left_d = aad_left_q - 1'b1;
      end
      if ((phase_q == PH_TEXT) || (phase_q == PH_CMAC)) begin
        text_left_d = text_left_q - 1'b1;
      end
      if ((phase_q == PH_AAD) || (phase_q == PH_TEXT) || (phase_q == PH_LEN)) begin
        first_d = 1'b0;
      end
    end
  end

  // Item fields (loaded only with emit)
  always_comb begin
    item_d = '0;
    item_d.job        = job_q;
    item_d.dir        = verify_q;
    item_d.tag_len    = tag_len_q;
    item_d.status     = status_cur;
    item_d.detail     = MAL_NONE;
    item_d.nbytes     = BlkCntWidth'(BlockBytes);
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
        end else if (head_i.cmac) begin
          item_d.kind       = ITEM_CMAC;
          item_d.data       = cmac_data;
          item_d.nbytes     = cmac_nbytes;
          item_d.hash_first = 1'b1;
          item_d.hash_last  = cmac_last;
          item_d.job_last   = cmac_last && !head_i.verify;
        end else begin
          item_d.kind   = ITEM_J0;
          item_d.status = head_i.status;
        end
      end
      PH_CMAC: begin
        item_d.kind      = ITEM_CMAC;
        item_d.data      = cmac_data;
        item_d.nbytes    = cmac_nbytes;
        item_d.hash_last = cmac_last;
        item_d.job_last  = cmac_last && !verify_q;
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
    if (start_j0) begin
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
      first_q      <= 1'b0;
      status_q     <= ST_OK;
    end else begin
      phase_q      <= phase_d;
      item_valid_q <= item_valid_d;
      hpow_valid_q <= hpow_valid_d;
      aad_left_q   <= aad_left_d;
      text_left_q  <= text_left_d;
      first_q      <= first_d;
      status_q     <= status_d;
    end
  end

  // Job registers (tag, verify, tag length, AAD and text lengths), loaded with the J0 item through
  // their own clock gate
  logic job_clk;

  jice_clk_gate u_job_cg (
    .clk_i    (clk_i),
    .en_i     (job_load),
    .test_en_i(test_en_i),
    .clk_o    (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q      <= head_i.job;
    verify_q   <= head_i.verify;
    tag_len_q  <= head_i.tag_len;
    aad_len_q  <= head_i.aad_len;
    text_len_q <= head_i.text_len;
  end

  // H powers of the job: loaded with J0 (zero when the job may not use its context), zeroed
  // once taken and, while no set waits, on a key purge
  assign hpow_en = start_j0 || (hpow_valid_q && hpow_ready_i) || (key_purge_i && !hpow_valid_q);
  assign hpow_d  = start_j0 ? head_key_i.hpow : '0;

  logic hpow_clk;
  logic item_clk;
  logic ctr_clk;
  logic key_clk;

  jice_clk_gate u_hpow_cg (
    .clk_i    (clk_i),
    .en_i     (hpow_en),
    .test_en_i(test_en_i),
    .clk_o    (hpow_clk)
  );

  always_ff @(posedge hpow_clk) begin
    hpow_q <= hpow_d;
  end

  jice_clk_gate u_item_cg (
    .clk_i    (clk_i),
    .en_i     (emit),
    .test_en_i(test_en_i),
    .clk_o    (item_clk)
  );

  always_ff @(posedge item_clk) begin
    item_q <= item_d;
  end

  // AES operand: the counter changes with J0 and TEXT items, the key with a job's first item
  // (zero when the job may not use its context), the CMAC subkey with a CMAC job's first item.
  // All are zeroed when the job's last item is taken without another job's first item behind it
  // (a counter of a hashed IV is derived from H), and on a key purge while no item holds them.
  assign key_idle  = (phase_q == PH_START) && !item_valid_q;
  assign key_clear = (item_valid_q && item_ready_i && item_q.job_last && !job_load) ||
                     (key_purge_i && key_idle && !job_load);

  always_comb begin
    ctr_en = job_load || key_clear || (emit && (phase_q == PH_TEXT));
    ctr_d  = '0;
    if (start_j0) begin
      ctr_d = j0;
    end else if (emit && (phase_q == PH_TEXT)) begin
      // inc32: the low 32 bits wrap, the upper 96 bits stay
      ctr_d = {ctr_q[127:32], ctr_q[31:0] + 32'd1};
    end
  end

  assign key_en     = job_load || key_clear;
  assign key_d      = job_load ? head_key_i.key : '0;
  assign key_size_d = job_load ? head_key_i.key_size : KEY_128;
  // Subkey of a CMAC message's last block: zero for a GCM job
  assign subkey_d   = start_cmac ? head_key_i.hpow[0] : '0;

  jice_clk_gate u_ctr_cg (
    .clk_i    (clk_i),
    .en_i     (ctr_en),
    .test_en_i(test_en_i),
    .clk_o    (ctr_clk)
  );

  always_ff @(posedge ctr_clk) begin
    ctr_q <= ctr_d;
  end

  jice_clk_gate u_key_cg (
    .clk_i    (clk_i),
    .en_i     (key_en),
    .test_en_i(test_en_i),
    .clk_o    (key_clk)
  );

  always_ff @(posedge key_clk) begin
    key_q      <= key_d;
    key_size_q <= key_size_d;
    subkey_q   <= subkey_d;
  end

  assign item_valid_o = item_valid_q;
  assign item_o       = item_q;
  always_comb begin
    aes_op_o.ctr      = ctr_q;
    aes_op_o.key      = key_q;
    aes_op_o.key_size = key_size_q;
  end
  assign hpow_valid_o = hpow_valid_q;
  assign hpow_o       = hpow_q;
  assign hpow_job_o   = job_q;

`ifndef JICE_NO_ASSERT
  logic item_wait;
  logic hpow_wait;
  logic blk_wait;
  logic take_data;
  jice_rd_client_e blk_client_exp;
  logic aad_last_exp;
  logic text_last_exp;
  logic unusable_start;
  logic item_take;
  logic hpow_take;
  logic item_starts_job;
  logic item_gcm_first;
  logic [JobTagWidth-1:0] blk_job_exp;
  logic cmac_phase;
  logic unusable_cmac;
  logic key_zero;
  logic [BlkCntWidth-1:0] cmac_blk_bytes;
  logic [HashNumWidth-1:0] hash_left_d;  // hash items of the job still to issue
  logic [HashNumWidth-1:0] hash_left_q;
  logic [1:0] pop_ahead_d;  // jobs popped minus J0 and END items taken
  logic [1:0] pop_ahead_q;
  logic [1:0] hpow_ahead_d;  // H-power sets taken minus first hash items taken
  logic [1:0] hpow_ahead_q;
  logic in_job_d;  // a J0 item was taken and the job's last item not yet
  logic in_job_q;

  assign item_wait       = item_valid_o && !item_ready_i;
  assign hpow_wait       = hpow_valid_o && !hpow_ready_i;
  assign blk_wait        = blk_valid_i && !blk_ready_o;
  assign take_data       = take;
  assign cmac_phase      = (phase_q == PH_CMAC) || (phase_q == PH_START);
  assign blk_client_exp  = (phase_q == PH_AAD) ? RD_AAD :
                           ((phase_q == PH_TEXT) || cmac_phase) ? RD_TEXT : RD_TAG;
  assign blk_job_exp     = (phase_q == PH_START) ? head_i.job : job_q;
  assign key_zero        = (aes_op_o.key == '0) && (subkey_q == '0);
  assign cmac_blk_bytes  = (cmac_last && (cmac_len_lo != 4'h0)) ? BlkCntWidth'(cmac_len_lo) :
                           BlkCntWidth'(BlockBytes);
  assign aad_last_exp    = (aad_left_q == BlkNumWidth'(1));
  assign text_last_exp   = (text_left_q == BlkNumWidth'(1));
  assign unusable_start  = start_j0 && (head_i.status inside {ST_CTX_ERR, ST_NO_KEY, ST_POLICY});
  assign unusable_cmac   = start_cmac &&
                           (head_i.status inside {ST_CTX_ERR, ST_NO_KEY, ST_POLICY});
  assign item_take       = item_valid_o && item_ready_i;
  assign hpow_take       = hpow_valid_o && hpow_ready_i;
  // A job opens with J0, END or its first CMAC item; the first GHASH item of a GCM job takes its
  // H powers (CMAC items take none)
  assign item_starts_job = (item_o.kind == ITEM_J0) || (item_o.kind == ITEM_END) ||
                           ((item_o.kind == ITEM_CMAC) && item_o.hash_first);
  assign item_gcm_first  = item_o.hash_first && (item_o.kind != ITEM_CMAC);

  // Bookkeeping from the ports only: the hash items of a job (AAD + TEXT + LEN), the pops of
  // the prepared-job buffer against the job-opening items, the H-power sets against the first
  // hash items, and the job framing of the item stream
  always_comb begin : p_assert_count
    hash_left_d  = hash_left_q;
    pop_ahead_d  = pop_ahead_q + 2'(pop_o) - 2'(item_take && item_starts_job);
    hpow_ahead_d = hpow_ahead_q + 2'(hpow_take) - 2'(item_take && item_gcm_first);
    in_job_d     = in_job_q;
    if (start_j0) begin
      hash_left_d = HashNumWidth'(head_i.aad_blks) + HashNumWidth'(head_i.text_blks) +
                    HashNumWidth'(1);
    end else if (emit && ((phase_q == PH_AAD) || (phase_q == PH_TEXT) || (phase_q == PH_LEN))) begin
      hash_left_d = hash_left_q - 1'b1;
    end
    if (item_take && item_starts_job && !item_o.job_last) begin
      in_job_d = 1'b1;
    end else if (item_take && item_o.job_last) begin
      in_job_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_left_q  <= '0;
      pop_ahead_q  <= '0;
      hpow_ahead_q <= '0;
      in_job_q     <= 1'b0;
    end else begin
      hash_left_q  <= hash_left_d;
      pop_ahead_q  <= pop_ahead_d;
      hpow_ahead_q <= hpow_ahead_d;
      in_job_q     <= in_job_d;
    end
  end

  `JICE_ASSERT(ItemStable_A, item_wait |=> item_valid_o && $stable(item_o) && $stable(aes_op_o))
  `JICE_ASSERT(HpowStable_A, hpow_wait |=> hpow_valid_o && $stable(hpow_o))
  `JICE_ASSERT(BlkStable_A, blk_wait |=> blk_valid_i && $stable(blk_i))
  // Each popped job gives exactly one J0 or END item, and that item follows its pop
  `JICE_ASSERT(PopAhead_A, pop_ahead_q <= 2'd1)
  `JICE_ASSERT(PopBeforeStart_A, item_valid_o && item_starts_job |-> pop_ahead_q == 2'd1)
  // Job framing: J0 and END open no job inside another; every other item lies inside a J0 job
  `JICE_ASSERT(StartOutsideJob_A, item_valid_o && item_starts_job |-> !in_job_q)
  `JICE_ASSERT(ItemInsideJob_A, item_valid_o && !item_starts_job |-> in_job_q)
  // The job's H-power set is taken before (or with) its first hash item; one set per job
  `JICE_ASSERT(HpowAhead_A, hpow_ahead_q <= 2'd1)
  `JICE_ASSERT(HashFirstAfterHpow_A, item_valid_o && item_gcm_first |-> hpow_ahead_q == 2'd1)
  // A job that may not use its context gets no key and no H powers (a CMAC job no subkey)
  `JICE_ASSERT(NoKeyUnusable_A, unusable_start |=> (aes_op_o.key == '0) && (hpow_q == '0))
  `JICE_ASSERT(NoKeyUnusableCmac_A, unusable_cmac |=> (aes_op_o.key == '0) && (subkey_q == '0))
  // The key and the subkey leave the operand register with the job's last item
  `JICE_ASSERT(KeyClearedAfterJob_A, item_take && item_q.job_last && !job_load |=> key_zero)
  // The read stream matches the job: client, tag, stream ends and byte counts
  `JICE_ASSERT(BlkClient_A, take_data |-> blk_i.client == blk_client_exp)
  `JICE_ASSERT(BlkUser_A, take_data |-> blk_i.user == UserWidth'(blk_job_exp))
  `JICE_ASSERT(CmacLast_A, take && cmac_phase && (phase_q != PH_TAG) |-> blk_i.last == cmac_last)
  `JICE_ASSERT(CmacBytes_A, take && cmac_phase |-> blk_i.nbytes == cmac_blk_bytes)
  `JICE_ASSERT(AadLast_A, take && (phase_q == PH_AAD) |-> blk_i.last == aad_last_exp)
  `JICE_ASSERT(TextLast_A, take && (phase_q == PH_TEXT) |-> blk_i.last == text_last_exp)
  `JICE_ASSERT(TextBytes_A, take && (phase_q == PH_TEXT) |-> blk_i.nbytes == text_nbytes)
  `JICE_ASSERT(TagLast_A, take && (phase_q == PH_TAG) |-> blk_i.last)
  `JICE_ASSERT(TagBytes_A, take && (phase_q == PH_TAG) |-> blk_i.nbytes == 5'(tag_len_q))
  `JICE_ASSERT(LenIsLastHash_A, (phase_q == PH_LEN) |-> hash_left_q == HashNumWidth'(1))
`endif

endmodule : jice_fmt_item
