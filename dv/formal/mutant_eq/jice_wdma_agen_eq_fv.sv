// Equivalence miter of jice_wdma_agen and its copy with the fault c15 of the mutant table (the
// default of split_left_d is 0 instead of split_left_q), for SymbiYosys through read_slang with
// the clock free (multiclock: split_left_q and the other clock-gated banks are read in the
// latch-and-AND form of jice_clk_gate, so a gated register captures its D input only at an edge
// that its enable opened). Both copies take the same free inputs (test_en_i low: scan is not a
// functional mode) from the same initial state: reset in the first step, and the registers
// without reset (data banks, FIFO entries, gate latches) assumed equal there, as one power-up
// state feeds both. Claim (EqOutputs_A): every output equal at every step. Lemmas that make it
// inductive, also asserted (they read the copies' registers): every register, FIFO entry and
// gate latch equal at every step, split_left_q among them.
`include "jice_assert.svh"
`include "jice_wdma_types.svh"
module jice_wdma_agen_eq_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
  import jice_wdma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_wdma_seq_t = `JICE_WDMA_SEQ_T(Cfg),
  localparam type jice_wdma_aw_cmd_t = `JICE_WDMA_AW_CMD_T(jice_wdma_seq_t),
  localparam type jice_wdma_w_cmd_t = `JICE_WDMA_W_CMD_T(Cfg)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     job_valid_i,
  input jice_wdma_seq_t           job_seq_i,
  input logic [SegCountWidth-1:0] job_segs_i,
  input logic                     seg_valid_i,
  input jice_seg_t                seg_i,
  input logic                     aw_ready_i,
  input logic                     w_ready_i
);

  localparam int unsigned SegFifoDepth = jice_wdma_seg_fifo_depth(Cfg);
  localparam int unsigned CmdFifoDepth = 4;

  `JICE_STATIC_ASSERT(SegFlops_A, SegFifoDepth <= 16,
                      "the miter reads the flop build of the segment FIFO")

  // Outputs of the original (a) and the mutated copy (b)
  typedef struct packed {
    logic              job_ready;
    logic              seg_ready;
    logic              aw_valid;
    jice_wdma_aw_cmd_t aw;
    logic              w_valid;
    jice_wdma_w_cmd_t  w;
    logic              idle;
  } outs_t;

  outs_t out_a;
  outs_t out_b;

  jice_wdma_agen #(
    .Cfg(Cfg)
  ) u_a (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .job_valid_i(job_valid_i),
    .job_ready_o(out_a.job_ready),
    .job_seq_i  (job_seq_i),
    .job_segs_i (job_segs_i),
    .seg_valid_i(seg_valid_i),
    .seg_ready_o(out_a.seg_ready),
    .seg_i      (seg_i),
    .aw_valid_o (out_a.aw_valid),
    .aw_ready_i (aw_ready_i),
    .aw_o       (out_a.aw),
    .w_valid_o  (out_a.w_valid),
    .w_ready_i  (w_ready_i),
    .w_o        (out_a.w),
    .idle_o     (out_a.idle)
  );

  jice_wdma_agen_c15 #(
    .Cfg(Cfg)
  ) u_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .job_valid_i(job_valid_i),
    .job_ready_o(out_b.job_ready),
    .job_seq_i  (job_seq_i),
    .job_segs_i (job_segs_i),
    .seg_valid_i(seg_valid_i),
    .seg_ready_o(out_b.seg_ready),
    .seg_i      (seg_i),
    .aw_valid_o (out_b.aw_valid),
    .aw_ready_i (aw_ready_i),
    .aw_o       (out_b.aw),
    .w_valid_o  (out_b.w_valid),
    .w_ready_i  (w_ready_i),
    .w_o        (out_b.w),
    .idle_o     (out_b.idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Register equality of the two copies (lemmas; the reset registers and the banks without reset)
  // ---------------------------------------------------------------------------------------------
  logic regs_eq;  // registers of the unit itself
  logic latch_eq;  // gated clocks of the unit
  logic fifo_eq;  // pointers, counts, entries and entry gated clocks of the three FIFOs

  assign regs_eq =
    (u_a.hdr_valid_q == u_b.hdr_valid_q) && (u_a.hdr_seq_q == u_b.hdr_seq_q) &&
    (u_a.hdr_left_q == u_b.hdr_left_q) && (u_a.seglen_valid_q == u_b.seglen_valid_q) &&
    (u_a.seglen_addr_q == u_b.seglen_addr_q) && (u_a.seglen_len_m1_q == u_b.seglen_len_m1_q) &&
    (u_a.seglen_seq_q == u_b.seglen_seq_q) &&
    (u_a.seglen_seg_last_q == u_b.seglen_seg_last_q) &&
    (u_a.split_valid_q == u_b.split_valid_q) && (u_a.split_page_q == u_b.split_page_q) &&
    (u_a.split_page_p1_q == u_b.split_page_p1_q) && (u_a.split_blk_q == u_b.split_blk_q) &&
    (u_a.split_lo_off_q == u_b.split_lo_off_q) && (u_a.split_hi_off_q == u_b.split_hi_off_q) &&
    (u_a.split_left_q == u_b.split_left_q) && (u_a.split_first_q == u_b.split_first_q) &&
    (u_a.split_seq_q == u_b.split_seq_q) && (u_a.split_seg_last_q == u_b.split_seg_last_q);

  assign latch_eq = (u_a.seglen_clk == u_b.seglen_clk) &&
                    (u_a.split_pos_clk == u_b.split_pos_clk);

  logic [SegFifoDepth-1:0] seg_entry_eq;
  logic [CmdFifoDepth-1:0] cmd_entry_eq;

  for (genvar e = 0; e < SegFifoDepth; e++) begin : g_seg_entry
    assign seg_entry_eq[e] =
      (u_a.g_seg_flops.u_seg_fifo.mem[e] == u_b.g_seg_flops.u_seg_fifo.mem[e]) &&
      (u_a.g_seg_flops.u_seg_fifo.g_entry[e].u_entry.g_gated.bank_clk ==
       u_b.g_seg_flops.u_seg_fifo.g_entry[e].u_entry.g_gated.bank_clk);
  end

  for (genvar e = 0; e < CmdFifoDepth; e++) begin : g_cmd_entry
    assign cmd_entry_eq[e] = (u_a.u_aw_fifo.mem[e] == u_b.u_aw_fifo.mem[e]) &&
                             (u_a.u_w_fifo.mem[e] == u_b.u_w_fifo.mem[e]);
  end

  assign fifo_eq =
    (u_a.g_seg_flops.u_seg_fifo.wr_ptr_q == u_b.g_seg_flops.u_seg_fifo.wr_ptr_q) &&
    (u_a.g_seg_flops.u_seg_fifo.rd_ptr_q == u_b.g_seg_flops.u_seg_fifo.rd_ptr_q) &&
    (u_a.g_seg_flops.u_seg_fifo.count_q == u_b.g_seg_flops.u_seg_fifo.count_q) &&
    (u_a.u_aw_fifo.wr_ptr_q == u_b.u_aw_fifo.wr_ptr_q) &&
    (u_a.u_aw_fifo.rd_ptr_q == u_b.u_aw_fifo.rd_ptr_q) &&
    (u_a.u_aw_fifo.count_q == u_b.u_aw_fifo.count_q) &&
    (u_a.u_w_fifo.wr_ptr_q == u_b.u_w_fifo.wr_ptr_q) &&
    (u_a.u_w_fifo.rd_ptr_q == u_b.u_w_fifo.rd_ptr_q) &&
    (u_a.u_w_fifo.count_q == u_b.u_w_fifo.count_q) && (&seg_entry_eq) && (&cmd_entry_eq);

  // The initializer marks the first step of the proof (formal only)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
      SameStart_M : assume (regs_eq && latch_eq && fifo_eq);
    end
  end

  always_comb begin
    if (!init_q) begin
      EqOutputs_A : assert (out_a == out_b);
      EqRegs_A : assert (regs_eq);
      EqSplitLeft_A : assert (u_a.split_left_q == u_b.split_left_q);
      EqLatches_A : assert (latch_eq);
      EqFifos_A : assert (fifo_eq);
      // Reachability (cover run): a burst of a multi-burst segment leaves, and a burst held under
      // backpressure, where the two copies' split_left_d differ and the gate stays closed
      StepNotLast_C : cover (rst_ni && u_a.split_step && !u_a.split_is_last);
      DefaultDiffers_C : cover (rst_ni && u_a.split_valid_q && (u_a.split_left_q != '0) &&
                                (u_a.split_left_d != u_b.split_left_d));
    end
  end
  // verilog_format: on

endmodule : jice_wdma_agen_eq_fv
