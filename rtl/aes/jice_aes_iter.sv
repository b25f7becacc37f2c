// Iterative AES: one four-stage round unit (jice_aes_round) with four blocks interleaved in its
// loop, each block in its own stage. The fourth-stage output feeds the first stage again.
//
// A block enters when the loop slot arriving at stage 1 is empty or is the one leaving, runs
// Nr rounds of its own key size (round number and key-schedule state travel with it) and may
// leave at the fourth-stage output only when it is done and is the oldest block in the loop.
// A block that is done earlier than an older one (shorter key) keeps circulating in bypass
// rounds, data unchanged, until the older blocks have left: output order = input order.
// Sequence numbers (2 bits, four slots) name the age; out_seq_q is the next block to leave.
// An inactive slot (in_active_i = 0) is done at once and leaves in order; it enables no data
// or key register.
// Latency: 4 * Nr of the block plus the wait for older blocks, at most
// jice_aes_latency(0, KeySizes) = 4 * Nmax. Throughput: four blocks per 4 * Nr cycles.
// Handshakes: valid/ready input (in_ready_o from registers only); output without stall.
`include "jice_assert.svh"
module jice_aes_iter
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;
#(
  parameter jice_cfg_t   Cfg       = JiceCfgZonalGateway,
  parameter int unsigned MetaWidth = 1,
  localparam bit [2:0]   KeySizes  = Cfg.AesKeySizes
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,    // forces the stage clock gates open (scan)
  // key purge pulse: clears every stage data and key register that holds no active block
  input  logic                 key_purge_i,
  // block input
  input  logic                 in_valid_i,
  output logic                 in_ready_o,
  input  logic                 in_active_i,
  input  jice_aes_op_t         in_op_i,
  input  logic [MetaWidth-1:0] in_meta_i,
  // block output
  output logic                 out_valid_o,
  output logic [127:0]         out_block_o,
  output logic [MetaWidth-1:0] out_meta_o
);

  localparam int unsigned SeqWidth = $clog2(AesIterSlots);
  localparam int unsigned LoopMetaWidth = SeqWidth + MetaWidth;
  localparam int unsigned Latency = jice_aes_latency(1'b0, KeySizes);
  localparam int unsigned CountWidth = $clog2(AesIterSlots + 1);

  // Round unit input (stage 1) and output (stage-4 registers)
  logic                     rin_valid;
  logic                     rin_active;
  logic [LoopMetaWidth-1:0] rin_meta;
  jice_aes_rstate_t         rin_state;
  logic [AesRoundWidth-1:0] rin_round;
  logic                     loop_valid;
  logic                     loop_active;
  logic [LoopMetaWidth-1:0] loop_meta;
  jice_aes_rstate_t         loop_state;
  logic [AesRoundWidth-1:0] loop_round;

  logic [SeqWidth-1:0]      loop_seq;
  logic [2:0]               loop_size_oh;
  // Only the bypass and last flags of the round control decide whether a block is done
  /* verilator lint_off UNUSEDSIGNAL */
  jice_aes_rctl_t           loop_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     loop_done;
  logic                     loop_exit;
  logic                     accept;

  // Sequence numbers of the next input and of the next output, blocks in the loop
  logic [SeqWidth-1:0]      in_seq_d;
  logic [SeqWidth-1:0]      in_seq_q;
  logic [SeqWidth-1:0]      out_seq_d;
  logic [SeqWidth-1:0]      out_seq_q;
  logic [CountWidth-1:0]    count_d;
  logic [CountWidth-1:0]    count_q;

  // The block at the fourth-stage output is done after its last round (or if inactive) and
  // leaves if it is also the oldest block in the loop.
  always_comb begin : retire
    loop_seq     = loop_meta[LoopMetaWidth-1-:SeqWidth];
    loop_size_oh = jice_aes_size_oh(loop_state.size, KeySizes);
    loop_ctl     = jice_aes_rctl(loop_size_oh, loop_round);
    loop_done    = !loop_active || loop_ctl.last || loop_ctl.bypass;
    loop_exit    = loop_valid && loop_done && (loop_seq == out_seq_q);
  end

  // The slot entering stage 1 is free when it is empty or its block leaves now
  assign in_ready_o = !loop_valid || loop_exit;
  assign accept     = in_valid_i && in_ready_o;

  always_comb begin : loop_input
    if (accept) begin
      rin_valid  = 1'b1;
      rin_active = in_active_i;
      rin_meta   = {in_seq_q, in_meta_i};
      rin_state  = jice_aes_init_state(in_op_i, KeySizes);
      rin_round  = AesRoundWidth'(1);
    end else begin
      rin_valid  = loop_valid && !loop_exit;
      rin_active = loop_active;
      rin_meta   = loop_meta;
      rin_state  = loop_state;
      rin_round  = (loop_round == AesRoundPast) ? AesRoundPast : loop_round + 1'b1;
    end
  end

  jice_aes_round #(
    .CarryRound(1'b1),
    .Cfg       (Cfg),
    .MetaWidth (LoopMetaWidth)
  ) u_round (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .in_valid_i  (rin_valid),
    .in_active_i (rin_active),
    .in_meta_i   (rin_meta),
    .in_state_i  (rin_state),
    .in_round_i  (rin_round),
    .out_valid_o (loop_valid),
    .out_active_o(loop_active),
    .out_meta_o  (loop_meta),
    .out_state_o (loop_state),
    .out_round_o (loop_round)
  );

  always_comb begin : counters
    in_seq_d  = accept ? in_seq_q + 1'b1 : in_seq_q;
    out_seq_d = loop_exit ? out_seq_q + 1'b1 : out_seq_q;
    count_d   = count_q + CountWidth'(accept) - CountWidth'(loop_exit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      count_q   <= '0;
    end else begin
      in_seq_q  <= in_seq_d;
      out_seq_q <= out_seq_d;
      count_q   <= count_d;
    end
  end

  assign out_valid_o = loop_exit;
  assign out_block_o = loop_state.data;
  assign out_meta_o  = loop_meta[MetaWidth-1:0];

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(KeySizesNonzero_A, KeySizes != 3'b000,
                      "Cfg.AesKeySizes must enable a key size")
  `JICE_STATIC_ASSERT(MetaWidth_A, MetaWidth >= 1, "MetaWidth must be at least 1")
  `JICE_STATIC_ASSERT(SlotsPow2_A, AesIterSlots == (1 << SeqWidth), "slots must be 2^n")

  `JICE_ASSERT(CountMax_A, count_q <= CountWidth'(AesIterSlots))
  `JICE_ASSERT(ExitInFlight_A, loop_exit |-> count_q != '0)
  `JICE_ASSERT(FullNoReady_A, count_q == CountWidth'(AesIterSlots) && !loop_exit |-> !in_ready_o)
  // The sequence numbers differ by the block count, modulo the slot count
  logic [SeqWidth-1:0] seq_gap;
  assign seq_gap = in_seq_q - out_seq_q;
  `JICE_ASSERT(SeqGap_A, count_q[SeqWidth-1:0] == seq_gap)
  // Input contract: an offered block is held until it is taken
  `JICE_ASSERT(InHold_A, in_valid_i && !in_ready_o |=> in_valid_i)
  `JICE_ASSERT(InStable_A, in_valid_i && !in_ready_o |=> $stable(in_op_i) && $stable(in_meta_i)
                           && $stable(in_active_i))

`ifndef JICE_NO_ASSERT
  // Latency bound: entry time of each sequence number, checked when the block leaves
  logic [15:0] chk_cycle_q;
  logic [15:0] chk_entry_q [AesIterSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_cycle_q <= '0;
    end else begin
      chk_cycle_q <= chk_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      chk_entry_q[in_seq_q] <= chk_cycle_q;
    end
  end

  `JICE_ASSERT(LatencyBound_A, loop_exit |-> (chk_cycle_q - chk_entry_q[loop_seq]) <= 16'(Latency))
`endif

endmodule : jice_aes_iter
