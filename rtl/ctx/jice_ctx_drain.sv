// Sweep and drain control of the context store: the sweep step of zeroize all and of the reset
// sweep, the snapshot of the formatter's job tags, the open-frame FIFO (jice_ctx_frames) and the
// drained condition that lets a key-load operation answer.
//
// Sweep: while sweep_run_i, one step per cycle from 0 to NumContexts + 1: the key word of
// context s is written at step s (s < NumContexts), the PN word two steps behind; sweep_last_o
// in the last step. Drain: the snapshot is taken one cycle after the write (snap_one_i) or at
// sweep step 1 of zeroize all; a snapshot tag clears for good once its tag is released, and the
// open frames of the operation's context (every open frame for zeroize all) are marked in the
// same cycle and stay marked until their result leaves the crypto core. drained_o: no snapshot
// tag, no marked open frame and no stale validated frame (stale_pending_i) is left. Checks: the
// key RAM output holds a word read after the last key RAM write whenever the store is idle and
// at every key purge.
// Latency: registered step and snapshot; drained_o from registers and stale_pending_i.
// Handshakes: none (the open-frame FIFO is pushed by answered frame starts with crypto work and
// popped by frame results, in order).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_drain
  import jice_cfg_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // inline frames with crypto work between frame start and frame result
  parameter int unsigned InlFrames = 32,
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned MaxJobs = Cfg.MaxJobs
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // sweep (reset sweep, zeroize all) and its writes of this cycle
  input  logic                   sweep_run_i,
  input  logic                   sweep_all_i,  // the sweep is zeroize all (not the reset sweep)
  output logic                   zero_all_first_o,  // step 0 of zeroize all
  output logic                   sweep_last_o,
  output logic                   sweep_key_wr_o,
  output logic [CtxIdxWidth-1:0] sweep_key_ctx_o,
  output logic                   sweep_pn_wr_o,
  output logic [CtxIdxWidth-1:0] sweep_pn_ctx_o,
  // drain of an install or zeroize one (snapshot in the cycle after the write) or zeroize all
  input  logic                   snap_one_i,
  input  logic                   all_i,
  input  logic [CtxIdxWidth-1:0] ctx_i,
  input  logic                   draining_i,  // the store waits for the drain
  input  logic [MaxJobs-1:0]     busy_tags_i,
  // open frames with crypto work: answered starts, and results that left the crypto core
  input  logic                   crypto_start_i,
  input  logic [CtxIdxWidth-1:0] crypto_start_ctx_i,
  input  logic                   res_done_i,
  output logic                   open_room_o,
  input  logic                   stale_pending_i,
  output logic                   drained_o,
  // key RAM use, for the check of its output: writes, reads, idle store, key purge
  input  logic                   key_wr_i,
  input  logic                   key_rd_i,
  input  logic                   idle_i,
  input  logic                   key_purge_i
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  // Sweep steps 0..NumContexts+1: key words at steps 0..N-1, PN words two steps behind
  localparam int unsigned SweepWidth = $clog2(NumContexts + 2);
  localparam int unsigned PnSweepLag = 2;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(MaxJobsCheck_A, (MaxJobs >= 1) && (MaxJobs <= 32),
                      "Cfg.MaxJobs must be 1..32")

  logic [SweepWidth-1:0] sweep_d;
  logic [SweepWidth-1:0] sweep_q;
  logic [MaxJobs-1:0] snap_tags_d;
  logic [MaxJobs-1:0] snap_tags_q;
  logic snap_load;
  logic open_marked;  // frames that read before the write have not finished

  assign zero_all_first_o = sweep_run_i && sweep_all_i && (sweep_q == '0);
  assign sweep_last_o    = (32'(sweep_q) == NumContexts + PnSweepLag - 1);
  assign sweep_key_wr_o  = sweep_run_i && (32'(sweep_q) < NumContexts);
  assign sweep_key_ctx_o = CtxIdxWidth'(sweep_q);
  assign sweep_pn_wr_o   = sweep_run_i && (32'(sweep_q) >= PnSweepLag);
  assign sweep_pn_ctx_o  = CtxIdxWidth'(sweep_q - SweepWidth'(PnSweepLag));

  always_comb begin
    sweep_d = '0;
    if (sweep_run_i && !sweep_last_o) begin
      sweep_d = sweep_q + 1'b1;
    end
  end

  // The snapshot is taken one cycle after the write (zeroize all: after the first sweep write,
  // while the sweep goes on): the formatter's tag vector then covers every read taken before the
  // write, and every frame start taken before it has been answered and has its entry in the
  // open-frame FIFO. Later reads return the new word and do not join it, except, for zeroize
  // all, a read taken in the first sweep cycle (answered zero). A snapshot tag clears for good
  // once its tag is released; a marked frame once its result has left the crypto core. Frames
  // of other contexts are not marked (zeroize all marks every frame).
  assign snap_load = snap_one_i || (sweep_run_i && sweep_all_i && (sweep_q == SweepWidth'(1)));

  always_comb begin
    snap_tags_d = snap_tags_q & busy_tags_i;
    if (snap_load) begin
      snap_tags_d = busy_tags_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= '0;
      snap_tags_q <= '0;
    end else begin
      sweep_q     <= sweep_d;
      snap_tags_q <= snap_tags_d;
    end
  end

  // Inline frames with crypto work, from their answered start to their result, in order
  jice_ctx_frames #(
    .Depth   (InlFrames),
    .CtxWidth(CtxIdxWidth)
  ) u_open (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (crypto_start_i),
    .push_ctx_i   (crypto_start_ctx_i),
    .pop_i        (res_done_i),
    .mark_i       (snap_load),
    .mark_all_i   (all_i),
    .mark_ctx_i   (ctx_i),
    /* verilator lint_off PINCONNECTEMPTY */  // results leave in order: the head is not needed
    .head_valid_o (),
    .head_ctx_o   (),
    .head_marked_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .any_marked_o (open_marked),
    .room_o       (open_room_o)
  );

  assign drained_o = (snap_tags_q == '0) && !open_marked && !stale_pending_i;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  logic ram_out_stale_d;
  logic ram_out_stale_q;  // a key RAM write since the last key RAM read, or reset

  always_comb begin
    ram_out_stale_d = ram_out_stale_q;
    if (key_wr_i) begin
      ram_out_stale_d = 1'b1;
    end else if (key_rd_i) begin
      ram_out_stale_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_out_stale_q <= 1'b1;
    end else begin
      ram_out_stale_q <= ram_out_stale_d;
    end
  end

  // The key RAM output holds a word read after the last key RAM write whenever the store is
  // idle and at every key purge (reset leaves it stale: flops without reset keep their word)
  `JICE_ASSERT(RamOutFreshIdle_A, idle_i |-> !ram_out_stale_q)
  `JICE_ASSERT(RamOutFreshPurge_A, key_purge_i |-> !ram_out_stale_q)
  // No frame start with crypto work in the snapshot cycle: the marks cover every earlier one
  `JICE_ASSERT(NoStartAtSnapshot_A, snap_load |-> !crypto_start_i)
  // The snapshot only shrinks while the store waits
  `JICE_ASSERT(SnapshotShrinks_A, draining_i |-> (snap_tags_d & ~snap_tags_q) == '0)
  `JICE_ASSERT(SweepRange_A, sweep_run_i |-> 32'(sweep_q) < NumContexts + PnSweepLag)
  `JICE_ASSERT(SnapOneNotSweep_A, snap_one_i |-> !sweep_run_i)

endmodule : jice_ctx_drain
