// PN unit of the context store: the inline port's frame start and frame end on the PN RAM
// (jice_ram_1p, one jice_ctx_pn_t per context) through a three-stage read-modify-write pipeline,
// with the key-load writes of the PN word in the same pipeline.
//
// R (request taken): the PN word is read (protect start, frame end); a frame start also reads
// its key word in the key RAM. C (next cycle): the words are at the RAM outputs; the start
// errors (NO_KEY, POLICY_FAIL, PN_EXHAUST; CTX_ERR is never raised, the RAM has no check code),
// the PN to use, the replay check and the new PN word are decided and registered into the
// responses and W. W: the new word is written. A word written by W is forwarded to the
// operation in C, so read-modify-writes of one context back to back are exact. A frame with a
// start error writes nothing and gets a response without key or H. Install epochs: one bit per
// context, flipped by each install and zeroize; a validated frame with crypto work queues the
// epoch of its start, and its frame end updates nothing and fails the replay check if the
// epoch changed since (the frame used the old key). Zeroize all writes zero words directly, two
// cycles behind the key RAM sweep, after the last W write of the operations before it.
// Latency: frame start taken at t, response at t + 2; frame end taken at t, response at t + 2.
// Handshakes: valid/ready; requests are taken while the response register is free and the
// pipeline holds no request of the same kind, so one start and one end per 3 cycles at most.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_pn
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // validated frames with crypto work between frame start and frame end
  parameter int unsigned InlFrames = 32,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // inline frame start
  input  logic                   start_req_valid_i,
  output logic                   start_req_ready_o,
  input  jice_inl_start_req_t    start_req_i,
  output logic                   start_rsp_valid_o,
  input  logic                   start_rsp_ready_i,
  output jice_inl_start_rsp_t    start_rsp_o,
  output jice_ctx_t              start_rsp_ctx_o,
  // inline frame end (replay read-modify-write)
  input  logic                   end_req_valid_i,
  output logic                   end_req_ready_o,
  input  jice_inl_end_req_t      end_req_i,
  output logic                   end_rsp_valid_o,
  input  logic                   end_rsp_ready_i,
  output jice_inl_end_rsp_t      end_rsp_o,
  // key RAM: port taken by a write, zero words, the start read and its word a cycle later
  input  logic                   key_busy_i,
  input  logic                   force_zero_i,
  output logic                   key_rd_o,
  output logic [CtxIdxWidth-1:0] key_rd_ctx_o,
  input  logic                   key_word_valid_i,
  input  jice_ctx_t              key_word_ctx_i,
  input  logic [CtxSciBits-1:0]  key_word_sci_i,
  input  jice_policy_t           key_word_policy_i,
  // key-load writes: install or zeroize one (through the pipeline, epoch flipped), zeroize all
  input  logic                   set_valid_i,
  input  logic [CtxIdxWidth-1:0] set_ctx_i,
  input  jice_ctx_pn_t           set_word_i,
  input  logic                   epoch_flip_all_i,
  input  logic                   rsp_clear_i,  // reset sweep: zero the empty response register
  input  logic                   sweep_wr_i,
  input  logic [CtxIdxWidth-1:0] sweep_ctx_i,
  // a frame start with crypto work was answered (key and H left for the inline port)
  output logic                   crypto_start_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  localparam int unsigned RamDepth = (NumContexts > 1) ? NumContexts : 2;
  localparam int unsigned FrameCntWidth = $clog2(InlFrames + 1);

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(FramesCheck_A, (InlFrames >= 4) && (InlFrames <= 256),
                      "InlFrames must be 4..256")

  // ---------------------------------------------------------------------------------------------
  // R: requests
  // ---------------------------------------------------------------------------------------------
  logic [NumContexts-1:0] epoch_d;
  logic [NumContexts-1:0] epoch_q;
  logic [CtxIdxWidth-1:0] start_ctx;
  logic [CtxIdxWidth-1:0] end_ctx;
  logic start_protect;
  logic start_pn_rd;  // the start needs the PN word
  logic start_take;
  logic end_take;
  logic end_stale;
  logic frame_room;
  logic r_slot_taken;  // a key-load write or the epoch flip of zeroize all takes the R slot
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_epoch;
  logic [FrameCntWidth-1:0] fifo_count;
  logic fifo_push;
  logic fifo_in_epoch;

  // C stage register
  logic c_valid_q;
  jice_ctx_pn_op_e c_op_q;
  logic [CtxIdxWidth-1:0] c_ctx_q;
  logic c_dir_q;
  logic c_forced_q;
  logic c_epoch_q;
  logic [31:0] c_pn_q;
  logic c_ok_q;
  logic c_stale_q;
  jice_ctx_pn_t c_set_q;
  logic c_start;
  logic c_end;

  // W stage register
  logic w_write_d;
  logic w_write_q;
  logic [CtxIdxWidth-1:0] w_ctx_q;
  jice_ctx_pn_t w_word_d;
  jice_ctx_pn_t w_word_q;

  // Response registers
  logic start_rsp_valid_q;
  logic end_rsp_valid_q;

  assign start_ctx     = start_req_i.ctx[CtxIdxWidth-1:0];
  assign end_ctx       = end_req_i.ctx[CtxIdxWidth-1:0];
  assign start_protect = (start_req_i.dir == CtxInlProtect);
  assign start_pn_rd   = start_protect && !force_zero_i;
  assign c_start       = c_valid_q && (c_op_q == PN_OP_START);
  assign c_end         = c_valid_q && (c_op_q == PN_OP_END);

  // The frame end of a frame whose context was installed or zeroized since its start
  assign end_stale  = (fifo_out_epoch != epoch_q[end_ctx]);
  // A start in C may still push
  assign frame_room = (32'(fifo_count) < InlFrames - 1);

  // A key-load write of the PN word and the first cycle of zeroize all take the R slot; then
  // frame starts go first (their ready depends on registers and the request only, so the key
  // RAM port decision for the formatter stays short); a read needs the PN port free of W
  // writes and of the sweep. Each kind takes at most one request per 3 cycles, so a frame end
  // waits at most one cycle behind a frame start.
  assign r_slot_taken      = set_valid_i || epoch_flip_all_i;
  assign start_req_ready_o = !r_slot_taken && !start_rsp_valid_q && !c_start && frame_room &&
                             (force_zero_i || !key_busy_i) &&
                             (!start_pn_rd || (!w_write_q && !sweep_wr_i));
  assign start_take        = start_req_valid_i && start_req_ready_o;
  assign end_req_ready_o   = !r_slot_taken && !start_take && !end_rsp_valid_q && !c_end &&
                             (end_stale || (!w_write_q && !sweep_wr_i));
  assign end_take          = end_req_valid_i && end_req_ready_o;

  assign key_rd_o     = start_take;
  assign key_rd_ctx_o = start_ctx;

  // Install epochs: flipped when a key-load write of the context enters the pipeline
  always_comb begin
    epoch_d = epoch_q;
    if (epoch_flip_all_i) begin
      epoch_d = ~epoch_q;
    end else if (set_valid_i) begin
      epoch_d[set_ctx_i] = !epoch_q[set_ctx_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // PN RAM port: sweep writes, W writes, then the read of the request taken
  // ---------------------------------------------------------------------------------------------
  logic pn_rd;
  logic pn_req;
  logic pn_we;
  logic [CtxIdxWidth-1:0] pn_addr;
  jice_ctx_pn_t pn_wdata;
  jice_ctx_pn_t pn_rdata;
  logic c_rd_q;  // the operation in C read the PN RAM

  assign pn_we  = sweep_wr_i || w_write_q;
  assign pn_rd  = (end_take && !end_stale) || (start_take && start_pn_rd);
  assign pn_req = pn_we || pn_rd;

  always_comb begin
    pn_addr  = end_ctx;
    pn_wdata = w_word_q;
    if (sweep_wr_i) begin
      pn_addr  = sweep_ctx_i;
      pn_wdata = '0;
    end else if (w_write_q) begin
      pn_addr = w_ctx_q;
    end else if (start_take) begin
      pn_addr = start_ctx;
    end
  end

  jice_ram_1p #(
    .Depth(RamDepth),
    .Width(PnWordWidth)
  ) u_pn_ram (
    .clk_i  (clk_i),
    .req_i  (pn_req),
    .we_i   (pn_we),
    .addr_i (pn_addr),
    .wdata_i(pn_wdata),
    .rdata_o(pn_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_rd_q    <= 1'b0;
    end else begin
      c_valid_q <= set_valid_i || end_take || start_take;
      c_rd_q    <= pn_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_valid_i || end_take || start_take) begin
      c_op_q     <= set_valid_i ? PN_OP_SET : (start_take ? PN_OP_START : PN_OP_END);
      c_ctx_q    <= set_valid_i ? set_ctx_i : (start_take ? start_ctx : end_ctx);
      c_dir_q    <= start_req_i.dir;
      c_forced_q <= force_zero_i;
      c_epoch_q  <= epoch_q[start_ctx];
      c_pn_q     <= end_req_i.pn;
      c_ok_q     <= end_req_i.ok;
      c_stale_q  <= end_stale;
      c_set_q    <= set_word_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // C: decisions
  // ---------------------------------------------------------------------------------------------
  jice_ctx_pn_t pn_cur;
  logic installed;
  logic protect;
  logic policy_fail;
  logic exhausted;
  logic crypto;
  logic [33:0] pn_plus_window;
  logic replay_pass;
  logic replay_ok;
  logic replay_update;
  jice_inl_start_rsp_t start_rsp_d;
  jice_inl_start_rsp_t start_rsp_q;
  jice_ctx_t start_ctx_d;
  jice_ctx_t start_ctx_q;
  logic start_rsp_load;
  logic start_rsp_valid_d;
  jice_inl_end_rsp_t end_rsp_q;
  logic end_rsp_valid_d;

  // The word W writes in this cycle is newer than the RAM output of the read one cycle before
  assign pn_cur = (w_write_q && (w_ctx_q == c_ctx_q)) ? w_word_q : pn_rdata;

  // Frame start: NO_KEY alone; else POLICY_FAIL and, when protecting, PN_EXHAUST as they apply
  assign installed   = key_word_ctx_i.installed;
  assign protect     = (c_dir_q == CtxInlProtect);
  assign policy_fail = installed && jice_ctx_inl_policy_fail(key_word_policy_i, c_dir_q);
  assign exhausted   = installed && protect && pn_cur.tx_next[32];
  assign crypto      = installed && !policy_fail && !exhausted;

  // Frame end: PN >= max(1, rx_next - window), written as PN + window >= rx_next (no negative
  // value); the receive next PN moves to PN + 1 only when ok and PN >= rx_next
  assign pn_plus_window = 34'(c_pn_q) + 34'(pn_cur.window);
  assign replay_pass    = (c_pn_q != '0) && (pn_plus_window >= 34'(pn_cur.rx_next));
  assign replay_ok      = replay_pass && !c_stale_q;
  assign replay_update  = c_ok_q && replay_ok && (33'(c_pn_q) >= pn_cur.rx_next);

  always_comb begin
    start_rsp_d            = '0;
    start_rsp_d.sci        = key_word_sci_i;
    start_rsp_d.pn          = (crypto && protect) ? pn_cur.tx_next[31:0] : '0;
    start_rsp_d.ctx_err     = 1'b0;
    start_rsp_d.no_key      = !installed;
    start_rsp_d.policy_fail = policy_fail;
    start_rsp_d.pn_exhaust  = exhausted;
    // A frame without crypto work gets no key and no H
    start_ctx_d            = '0;
    start_ctx_d.installed  = installed;
    if (crypto) begin
      start_ctx_d = key_word_ctx_i;
    end
  end

  always_comb begin
    w_write_d = 1'b0;
    w_word_d  = pn_cur;
    if (c_valid_q) begin
      unique case (c_op_q)
        PN_OP_START: begin
          w_write_d        = crypto && protect;
          w_word_d.tx_next = pn_cur.tx_next + PnOne;
        end
        PN_OP_END: begin
          w_write_d        = replay_update;
          w_word_d.rx_next = 33'(c_pn_q) + PnOne;
        end
        default: begin
          w_write_d = 1'b1;
          w_word_d  = c_set_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_write_q <= 1'b0;
    end else begin
      w_write_q <= w_write_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      w_ctx_q  <= c_ctx_q;
      w_word_q <= w_word_d;
    end
  end

  // Validated frames with crypto work queue their start epoch for their frame end
  assign fifo_push     = c_start && crypto && !protect;
  assign fifo_in_epoch = c_epoch_q;

  jice_fifo #(
    .T    (logic),
    .Depth(InlFrames)
  ) u_epoch_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (fifo_push),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in_epoch),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(end_take),
    .out_data_o (fifo_out_epoch),
    .count_o    (fifo_count)
  );

  assign crypto_start_o = c_start && crypto;

  // Start response register: zeroed when the inline port takes it
  always_comb begin
    start_rsp_valid_d = start_rsp_valid_q;
    start_rsp_load    = 1'b0;
    if (c_start) begin
      start_rsp_valid_d = 1'b1;
      start_rsp_load    = 1'b1;
    end else if (start_rsp_valid_q && start_rsp_ready_i) begin
      start_rsp_valid_d = 1'b0;
      start_rsp_load    = 1'b1;
    end else if (rsp_clear_i && !start_rsp_valid_q) begin
      start_rsp_load = 1'b1;
    end
  end

  always_comb begin
    end_rsp_valid_d = end_rsp_valid_q;
    if (c_end) begin
      end_rsp_valid_d = 1'b1;
    end else if (end_rsp_ready_i) begin
      end_rsp_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_rsp_valid_q <= 1'b0;
      end_rsp_valid_q   <= 1'b0;
    end else begin
      start_rsp_valid_q <= start_rsp_valid_d;
      end_rsp_valid_q   <= end_rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_rsp_load) begin
      start_rsp_q <= c_start ? start_rsp_d : '0;
      start_ctx_q <= c_start ? start_ctx_d : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_end) begin
      end_rsp_q.replay_ok <= replay_ok;
    end
  end

  assign start_rsp_valid_o = start_rsp_valid_q;
  assign start_rsp_o       = start_rsp_q;
  assign start_rsp_ctx_o   = start_ctx_q;
  assign end_rsp_valid_o   = end_rsp_valid_q;
  assign end_rsp_o         = end_rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  logic start_req_wait;
  logic end_req_wait;
  logic start_rsp_wait;
  logic end_rsp_wait;

  assign start_req_wait = start_req_valid_i && !start_req_ready_o;
  assign end_req_wait   = end_req_valid_i && !end_req_ready_o;
  assign start_rsp_wait = start_rsp_valid_o && !start_rsp_ready_i;
  assign end_rsp_wait   = end_rsp_valid_o && !end_rsp_ready_i;

  `JICE_ASSERT(StartReqStable_A, start_req_wait |=> start_req_valid_i && $stable(start_req_i))
  `JICE_ASSERT(EndReqStable_A, end_req_wait |=> end_req_valid_i && $stable(end_req_i))
  `JICE_ASSERT(StartRspStable_A, start_rsp_wait |=> start_rsp_valid_o && $stable(start_rsp_o)
                                 && $stable(start_rsp_ctx_o))
  `JICE_ASSERT(EndRspStable_A, end_rsp_wait |=> end_rsp_valid_o && $stable(end_rsp_o))
  `JICE_ASSERT(StartRange_A, start_req_valid_i |-> 32'(start_req_i.ctx) < NumContexts)
  `JICE_ASSERT(EndRange_A, end_req_valid_i |-> 32'(end_req_i.ctx) < NumContexts)
  // Every frame end belongs to a validated frame with crypto work answered before
  `JICE_ASSERT(EndHasStart_A, end_req_valid_i |-> fifo_out_valid)
  `JICE_ASSERT(EpochFifoRoom_A, fifo_push |-> fifo_in_ready)
  // The key word of a start arrives with it in C
  `JICE_ASSERT(KeyWordAligned_A, key_word_valid_i == c_start)
  `JICE_ASSERT(OneRequestPerSlot_A, $onehot0({set_valid_i, start_take, end_take}))
  // One user of the PN port per cycle; no W write during the sweep
  `JICE_ASSERT(PnPortOneUser_A, !(pn_we && pn_rd))
  `JICE_ASSERT(SweepAfterWrites_A, sweep_wr_i |-> !w_write_q && !set_valid_i)
  `JICE_ASSERT(SetNotForced_A, set_valid_i |-> !force_zero_i && !sweep_wr_i)
  // An operation in C that uses the PN word has read it; responses wait for free registers
  `JICE_ASSERT(ReadBeforeUse_A,
               (c_start && !c_forced_q && protect) || (c_end && !c_stale_q) |-> c_rd_q)
  `JICE_ASSERT(StartRspFree_A, c_start |-> !start_rsp_valid_q)
  `JICE_ASSERT(EndRspFree_A, c_end |-> !end_rsp_valid_q)
  `JICE_ASSERT(ForcedNoKey_A, c_start && c_forced_q |-> !crypto)
  `JICE_ASSERT(SetRange_A, set_valid_i |-> 32'(set_ctx_i) < NumContexts)
  `JICE_ASSERT(SweepRange_A, sweep_wr_i |-> 32'(sweep_ctx_i) < NumContexts)

endmodule : jice_ctx_pn
