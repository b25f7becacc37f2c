// PN threshold events of the context store: a warning per context when its transmit PN reaches
// the threshold of its suite, once per key, queued so that no context's warning is lost.
//
// Inputs come from the PN pipeline's W stage (registers): clear the context's flag (install,
// zeroize one) and compare its transmit PN (the PN a protect took, an install's or a set's new
// value) against pn_thresh_i (32-bit PNs) or xpn_thresh_i (XPN). The compare is registered (E
// stage); in E a hit on a context whose flag is clear sets its flag and its pending bit. The
// lowest-numbered pending context is loaded into the report register (its pending bit cleared),
// which the register file takes when INL_PN_CTX is free. clear_all_i (zeroize all, reset sweep)
// clears every flag and pending bit.
// Latency: W compare in cycle t, flag and pending bit set at the end of t + 1, report register
// loaded at the end of t + 2 when free.
// Handshakes: event_valid_o / event_ready_i valid/ready; the inputs have no ready.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_pn_event
  import jice_cfg_pkg::*;
  import jice_ctx_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // thresholds (register file, core clock domain)
  input  logic [31:0]            pn_thresh_i,
  input  logic [63:0]            xpn_thresh_i,
  // the word in the PN pipeline's W stage
  input  logic                   clear_i,
  input  logic                   check_i,
  input  logic [CtxIdxWidth-1:0] ctx_i,
  input  logic                   xpn_i,
  input  logic [PnStateBits-1:0] pn_i,
  input  logic                   clear_all_i,
  // events to the register file, one context at a time
  output logic                   event_valid_o,
  input  logic                   event_ready_i,
  output logic [CtxIdxWidth-1:0] event_ctx_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  // Priority tree over the pending bits: a power of two of leaves
  localparam int unsigned TreeLevels = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned TreeLeaves = 1 << TreeLevels;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")

  // ---------------------------------------------------------------------------------------------
  // Compare in W, registered into E
  // ---------------------------------------------------------------------------------------------
  logic at_thresh;
  logic e_clear_q;
  logic e_hit_q;
  logic [CtxIdxWidth-1:0] e_ctx_q;

  // A PN past 2^64 - 1 (bit 64) is above every threshold; 32-bit PNs stay at or below 2^32
  assign at_thresh = xpn_i ? (pn_i >= PnStateBits'(xpn_thresh_i)) :
                             (pn_i >= PnStateBits'(pn_thresh_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_clear_q <= 1'b0;
      e_hit_q   <= 1'b0;
      e_ctx_q   <= '0;
    end else begin
      e_clear_q <= clear_i;
      e_hit_q   <= check_i && at_thresh;
      e_ctx_q   <= ctx_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // E: flags (warned since the last install) and pending bits
  // ---------------------------------------------------------------------------------------------
  logic [NumContexts-1:0] warned_d;
  logic [NumContexts-1:0] warned_q;
  logic [NumContexts-1:0] pending_d;
  logic [NumContexts-1:0] pending_q;
  logic [NumContexts-1:0] e_sel;  // one-hot: the context in E
  logic [NumContexts-1:0] take_sel;  // one-hot: the pending bit loaded into the report register
  logic e_warned;
  logic report_load;
  logic report_valid_q;
  logic [CtxIdxWidth-1:0] report_ctx_q;
  logic first_valid;
  logic [CtxIdxWidth-1:0] first_ctx;

  always_comb begin
    e_sel    = '0;
    take_sel = '0;
    e_sel[e_ctx_q]      = 1'b1;
    take_sel[first_ctx] = report_load;
  end

  // The flag as E sees it: cleared by an install or zeroize one in the same step
  assign e_warned = |(warned_q & e_sel) && !e_clear_q;

  always_comb begin
    warned_d  = warned_q;
    pending_d = pending_q & ~take_sel;
    if (e_clear_q) begin
      warned_d  = warned_d & ~e_sel;
      pending_d = pending_d & ~e_sel;
    end
    if (e_hit_q && !e_warned) begin
      warned_d  = warned_d | e_sel;
      pending_d = pending_d | e_sel;
    end
    if (clear_all_i) begin
      warned_d  = '0;
      pending_d = '0;
    end
  end

  // Lowest-numbered pending context: a binary tree of TreeLevels 2:1 selections (no chain)
  logic [TreeLeaves-1:0] leaf_valid;

  assign leaf_valid = TreeLeaves'(pending_q);

  for (genvar l = 0; l <= TreeLevels; l++) begin : g_lvl
    localparam int unsigned Nodes = TreeLeaves >> l;
    logic [Nodes-1:0] valid;
    logic [CtxIdxWidth-1:0] idx [Nodes];
    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (l == 0) begin : g_leaf
        assign valid[n] = leaf_valid[n];
        assign idx[n]   = CtxIdxWidth'(n);
      end else begin : g_pair
        assign valid[n] = g_lvl[l-1].valid[2*n] || g_lvl[l-1].valid[2*n+1];
        assign idx[n]   = g_lvl[l-1].valid[2*n] ? g_lvl[l-1].idx[2*n] : g_lvl[l-1].idx[2*n+1];
      end
    end
  end

  assign first_valid = g_lvl[TreeLevels].valid[0];
  assign first_ctx   = g_lvl[TreeLevels].idx[0];

  // Report register: loaded when free (or taken in this cycle) and a context is pending
  assign report_load = first_valid && (!report_valid_q || event_ready_i) && !clear_all_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warned_q       <= '0;
      pending_q      <= '0;
      report_valid_q <= 1'b0;
      report_ctx_q   <= '0;
    end else begin
      warned_q  <= warned_d;
      pending_q <= pending_d;
      if (report_load) begin
        report_valid_q <= 1'b1;
        report_ctx_q   <= first_ctx;
      end else if (event_ready_i) begin
        report_valid_q <= 1'b0;
      end
    end
  end

  assign event_valid_o = report_valid_q;
  assign event_ctx_o   = report_ctx_q;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(EventStable_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable
                              (event_ctx_o))
  `JICE_ASSERT(CtxRange_A, clear_i || check_i |-> 32'(ctx_i) < NumContexts)
  `JICE_ASSERT(ReportRange_A, event_valid_o |-> 32'(event_ctx_o) < NumContexts)
  // A context is pending or being reported only when its flag is set
  `JICE_ASSERT(PendingWarned_A, (pending_q & ~warned_q) == '0)
  // The tree's choice is pending, and no lower-numbered context is
  logic [NumContexts-1:0] below_first;

  assign below_first = (NumContexts'(1) << first_ctx) - 1'b1;

  `JICE_ASSERT(FirstPending_A,
               first_valid |-> pending_q[first_ctx] && ((pending_q & below_first) == '0))

endmodule : jice_ctx_pn_event
