// Unrolled AES pipeline: Nmax rounds of four stages, one block per cycle, fixed latency.
//
// Nmax follows Cfg.AesKeySizes (10, 12 or 14 rounds for 128, 192, 256 as the largest size). The
// initial AddRoundKey and the right alignment of the key into the key-schedule window are folded
// into the first S-box stage of round 1. Every block carries its own key-schedule state, so key
// and key size may change on every cycle; blocks of a shorter key pass the rounds after their
// last round unchanged, so all blocks take 4 * Nmax cycles and leave in the order they entered.
// Latency: jice_aes_latency(1, KeySizes) = 4 * Nmax cycles (56 with AES-256 built).
// Handshakes: in_ready_o is constant 1; out_valid_o has no ready (no output stall).
// in_active_i = 0: the slot carries valid and meta only; no data or key register is enabled.
`include "jice_assert.svh"
module jice_aes_unrolled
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

  localparam int unsigned NumRounds = jice_aes_max_rounds(KeySizes);
  localparam int unsigned Latency = jice_aes_latency(1'b1, KeySizes);

  // Round r takes its input from index r-1 and drives index r
  logic                     rnd_valid  [NumRounds+1];
  logic                     rnd_active [NumRounds+1];
  logic [MetaWidth-1:0]     rnd_meta   [NumRounds+1];
  jice_aes_rstate_t         rnd_state  [NumRounds+1];

  assign in_ready_o    = 1'b1;
  assign rnd_valid[0]  = in_valid_i;
  assign rnd_active[0] = in_active_i;
  assign rnd_meta[0]   = in_meta_i;
  assign rnd_state[0]  = jice_aes_init_state(in_op_i, KeySizes);

  for (genvar r = 1; r <= NumRounds; r++) begin : g_round
    jice_aes_round #(
      .CarryRound(1'b0),
      .KeyOut    (r < NumRounds),
      .Cfg       (Cfg),
      .MetaWidth (MetaWidth)
    ) u_round (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .key_purge_i (key_purge_i),
      .in_valid_i  (rnd_valid[r-1]),
      .in_active_i (rnd_active[r-1]),
      .in_meta_i   (rnd_meta[r-1]),
      .in_state_i  (rnd_state[r-1]),
      .in_round_i  (AesRoundWidth'(r)),
      .out_valid_o (rnd_valid[r]),
      .out_active_o(rnd_active[r]),
      .out_meta_o  (rnd_meta[r]),
      .out_state_o (rnd_state[r]),
      // The round number of a fixed round is a constant and is not needed downstream.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_round_o ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign out_valid_o = rnd_valid[NumRounds];
  assign out_block_o = rnd_state[NumRounds].data;
  assign out_meta_o  = rnd_meta[NumRounds];

  // The window, SubWord input, size and activity after the last round are not
  // needed: the output is the data only.
  logic unused_last;
  assign unused_last = rnd_active[NumRounds] ^ (^rnd_state[NumRounds].key_win)
                     ^ (^rnd_state[NumRounds].sub_word_in) ^ (^rnd_state[NumRounds].size);

  `JICE_STATIC_ASSERT(KeySizesNonzero_A, KeySizes != 3'b000,
                      "Cfg.AesKeySizes must enable a key size")
  `JICE_STATIC_ASSERT(MetaWidth_A, MetaWidth >= 1, "MetaWidth must be at least 1")

  // Fixed latency: every input slot leaves after Latency cycles with its meta
  `JICE_ASSERT(LatencyFwd_A, in_valid_i |-> ##Latency out_valid_o)
  // The checks look back over the whole pipeline depth by design.
  /* verilator lint_off TICKCOUNT */
  `JICE_ASSERT(LatencyBwd_A, out_valid_o |-> $past(in_valid_i, Latency))
  `JICE_ASSERT(MetaKept_A, out_valid_o |-> out_meta_o == $past(in_meta_i, Latency))
  /* verilator lint_on TICKCOUNT */

endmodule : jice_aes_unrolled
