// One AES round in four register stages, with the key step of the same round beside the data.
//
// Stage 1: S-box s1 (isomorphic map, norm) of the 16 state bytes and of the 4 bytes of the
// SubWord input. Stage 2: GF(2^4) inversion. Stage 3: products by d^-1, inverse map and affine
// transform. Stage 4: ShiftRows, MixColumns (not in the last round), AddRoundKey, and the key
// step: the four next schedule words from the window and SubWord, the round key, and the
// SubWord input of the next round, so that no stage holds an S-box behind an XOR chain.
// CarryRound = 0: in_round_i is the constant round number of this instance (unrolled pipeline);
// CarryRound = 1: the round number travels with the block (iterative loop). A block whose key
// size has fewer rounds than the round number passes unchanged (bypass).
// Latency: 4 cycles, no stall. Control (valid, active, meta, size, round) on clk_i with reset.
// Each stage has a data bank and a key bank, each on its own clock gate, opened by its load
// condition (valid and active; for the key also "key still needed") or by key_purge_i. A bank
// clocked without a load is cleared: as the pipeline never stalls, a bank not loaded at an edge
// holds no live block after it, so a purge clears every copy of key material not in use.
// Handshakes: none; a valid block is taken every cycle and leaves 4 cycles later.
`include "jice_assert.svh"
module jice_aes_round
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;
#(
  parameter bit          CarryRound = 1'b0,
  // The stage-4 key state leaves the round (0: the last round of the unrolled pipeline, whose
  // window and SubWord input nothing reads; the bank and its gate are not built)
  parameter bit          KeyOut     = 1'b1,
  parameter jice_cfg_t   Cfg        = JiceCfgZonalGateway,
  parameter int unsigned MetaWidth  = 1,
  localparam bit [2:0]   KeySizes   = Cfg.AesKeySizes
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     test_en_i,    // forces the bank clock gates open (scan)
  // key purge: clears every bank that is not loaded with an active block at this edge
  input  logic                     key_purge_i,
  // round input
  input  logic                     in_valid_i,
  input  logic                     in_active_i,
  input  logic [MetaWidth-1:0]     in_meta_i,
  input  jice_aes_rstate_t         in_state_i,
  input  logic [AesRoundWidth-1:0] in_round_i,   // round number 1..15 of the block
  // round output, from the fourth-stage registers
  output logic                     out_valid_o,
  output logic                     out_active_o,
  output logic [MetaWidth-1:0]     out_meta_o,
  output jice_aes_rstate_t         out_state_o,
  output logic [AesRoundWidth-1:0] out_round_o
);

  // Simulation build time: Verilator compiles one body for all rounds instead of inlining each
  /* verilator no_inline_module */

  localparam int unsigned WinWords = jice_aes_win_words(KeySizes);

  typedef logic [WinWords-1:0][31:0] win_reg_t;

  // ---------------------------------------------------------------------------------------------
  // Stage control: valid (every cycle), active and meta (enabled by valid), key size, round
  // number and "key still needed" (enabled by valid and active); all reset
  // ---------------------------------------------------------------------------------------------
  logic                     s1_valid_q;
  logic                     s2_valid_q;
  logic                     s3_valid_q;
  logic                     s4_valid_q;
  logic                     s1_active_q;
  logic                     s2_active_q;
  logic                     s3_active_q;
  logic                     s4_active_q;
  logic [MetaWidth-1:0]     s1_meta_q;
  logic [MetaWidth-1:0]     s2_meta_q;
  logic [MetaWidth-1:0]     s3_meta_q;
  logic [MetaWidth-1:0]     s4_meta_q;
  jice_key_size_e           s1_size_q;
  jice_key_size_e           s2_size_q;
  jice_key_size_e           s3_size_q;
  jice_key_size_e           s4_size_q;
  // The key state of this round is used by the block (not a bypassed round)
  logic                     s1_key_needed_q;
  logic                     s2_key_needed_q;
  logic                     s3_key_needed_q;
  logic [AesRoundWidth-1:0] s0_round;
  logic [AesRoundWidth-1:0] s1_round;
  logic [AesRoundWidth-1:0] s2_round;
  logic [AesRoundWidth-1:0] s3_round;
  logic [AesRoundWidth-1:0] s4_round;

  logic [2:0]               s0_size_oh;
  logic [2:0]               s2_size_oh;
  logic [2:0]               s3_size_oh;
  jice_aes_rctl_t           s3_ctl;
  // Stages 1 and 3 need only the bypass flag of the round control
  /* verilator lint_off UNUSEDSIGNAL */
  jice_aes_rctl_t           s0_ctl;
  jice_aes_rctl_t           s2_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  // Load conditions: control (valid), data bank (valid and active), key bank (key needed)
  logic                     s1_en;
  logic                     s2_en;
  logic                     s3_en;
  logic                     s4_en;
  logic                     s1_data_en;
  logic                     s2_data_en;
  logic                     s3_data_en;
  logic                     s4_data_en;
  logic                     s1_key_en;
  logic                     s2_key_en;
  logic                     s3_key_en;
  logic                     s4_key_en;

  // Bank clock gates: enable (load or purge) and gated clock
  logic                     s1_data_clk_en;
  logic                     s2_data_clk_en;
  logic                     s3_data_clk_en;
  logic                     s4_data_clk_en;
  logic                     s1_key_clk_en;
  logic                     s2_key_clk_en;
  logic                     s3_key_clk_en;
  logic                     s4_key_clk_en;
  logic                     s1_data_clk;
  logic                     s2_data_clk;
  logic                     s3_data_clk;
  logic                     s4_data_clk;
  logic                     s1_key_clk;
  logic                     s2_key_clk;
  logic                     s3_key_clk;
  logic                     s4_key_clk;

  // Data banks
  jice_aes_sb_t [15:0]      s1_data_d;
  jice_aes_sb_t [15:0]      s1_data_q;
  jice_aes_sb_t [15:0]      s2_data_d;
  jice_aes_sb_t [15:0]      s2_data_q;
  logic [127:0]             s3_data_d;
  logic [127:0]             s3_data_q;
  logic [127:0]             s4_data_d;
  logic [127:0]             s4_data_q;
  // Key banks: S-box stages of the SubWord input, SubWord, next SubWord input, and the window
  jice_aes_sb_t [3:0]       s1_key_sbox_d;
  jice_aes_sb_t [3:0]       s1_key_sbox_q;
  jice_aes_sb_t [3:0]       s2_key_sbox_d;
  jice_aes_sb_t [3:0]       s2_key_sbox_q;
  logic [31:0]              s3_sub_word_d;
  logic [31:0]              s3_sub_word_q;
  logic [31:0]              s4_sub_word_in_d;
  logic [31:0]              s4_sub_word_in_q;
  win_reg_t                 s1_key_win_d;
  win_reg_t                 s1_key_win_q;
  win_reg_t                 s2_key_win_d;
  win_reg_t                 s2_key_win_q;
  win_reg_t                 s3_key_win_d;
  win_reg_t                 s3_key_win_q;
  win_reg_t                 s4_key_win_d;
  win_reg_t                 s4_key_win_q;
  jice_aes_win_t            s3_key_win_full;
  jice_aes_kstep_t          s4_kstep;

  if (CarryRound) begin : g_round_carry
    logic [AesRoundWidth-1:0] s1_round_q;
    logic [AesRoundWidth-1:0] s2_round_q;
    logic [AesRoundWidth-1:0] s3_round_q;
    logic [AesRoundWidth-1:0] s4_round_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_round_q <= '0;
        s2_round_q <= '0;
        s3_round_q <= '0;
        s4_round_q <= '0;
      end else begin
        if (s1_data_en) begin
          s1_round_q <= in_round_i;
        end
        if (s2_data_en) begin
          s2_round_q <= s1_round_q;
        end
        if (s3_data_en) begin
          s3_round_q <= s2_round_q;
        end
        if (s4_data_en) begin
          s4_round_q <= s3_round_q;
        end
      end
    end

    assign s0_round = in_round_i;
    assign s1_round = s1_round_q;
    assign s2_round = s2_round_q;
    assign s3_round = s3_round_q;
    assign s4_round = s4_round_q;
  end else begin : g_round_const
    // in_round_i is tied to a constant by the parent: no register is needed
    assign s0_round = in_round_i;
    assign s1_round = in_round_i;
    assign s2_round = in_round_i;
    assign s3_round = in_round_i;
    assign s4_round = in_round_i;
  end

  // Round control of the block in each stage (constant table indexed by size and round)
  always_comb begin : ctl_decode
    s0_size_oh = jice_aes_size_oh(in_state_i.size, KeySizes);
    s2_size_oh = jice_aes_size_oh(s2_size_q, KeySizes);
    s3_size_oh = jice_aes_size_oh(s3_size_q, KeySizes);
    s0_ctl     = jice_aes_rctl(s0_size_oh, s0_round);
    s2_ctl     = jice_aes_rctl(s2_size_oh, s2_round);
    s3_ctl     = jice_aes_rctl(s3_size_oh, s3_round);
  end

  // The key size and round of stage 1 are used only through stage 2 onwards.
  logic unused_s1_round;
  assign unused_s1_round = ^s1_round;

  // Load conditions. The key state of a bypassed round, and the window and SubWord input after
  // the block's last round, are not needed any more and are not loaded.
  always_comb begin : enables
    s1_en      = in_valid_i;
    s2_en      = s1_valid_q;
    s3_en      = s2_valid_q;
    s4_en      = s3_valid_q;
    s1_data_en = in_valid_i && in_active_i;
    s2_data_en = s1_valid_q && s1_active_q;
    s3_data_en = s2_valid_q && s2_active_q;
    s4_data_en = s3_valid_q && s3_active_q;
    s1_key_en  = s1_data_en && !s0_ctl.bypass;
    s2_key_en  = s2_data_en && s1_key_needed_q;
    s3_key_en  = s3_data_en && s2_key_needed_q;
    s4_key_en  = s4_data_en && s3_key_needed_q && !s3_ctl.last;
  end

  // Clock enables of the banks: the load, or a purge (which clears the banks not loaded)
  always_comb begin : clock_enables
    s1_data_clk_en = s1_data_en || key_purge_i;
    s2_data_clk_en = s2_data_en || key_purge_i;
    s3_data_clk_en = s3_data_en || key_purge_i;
    s4_data_clk_en = s4_data_en || key_purge_i;
    s1_key_clk_en  = s1_key_en || key_purge_i;
    s2_key_clk_en  = s2_key_en || key_purge_i;
    s3_key_clk_en  = s3_key_en || key_purge_i;
    s4_key_clk_en  = s4_key_en || key_purge_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_active_q <= 1'b0;
      s1_meta_q   <= '0;
      s2_active_q <= 1'b0;
      s2_meta_q   <= '0;
      s3_active_q <= 1'b0;
      s3_meta_q   <= '0;
      s4_active_q <= 1'b0;
      s4_meta_q   <= '0;
    end else begin
      if (s1_en) begin
        s1_active_q <= in_active_i;
        s1_meta_q   <= in_meta_i;
      end
      if (s2_en) begin
        s2_active_q <= s1_active_q;
        s2_meta_q   <= s1_meta_q;
      end
      if (s3_en) begin
        s3_active_q <= s2_active_q;
        s3_meta_q   <= s2_meta_q;
      end
      if (s4_en) begin
        s4_active_q <= s3_active_q;
        s4_meta_q   <= s3_meta_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_size_q       <= KEY_128;
      s1_key_needed_q <= 1'b0;
      s2_size_q       <= KEY_128;
      s2_key_needed_q <= 1'b0;
      s3_size_q       <= KEY_128;
      s3_key_needed_q <= 1'b0;
      s4_size_q       <= KEY_128;
    end else begin
      if (s1_data_en) begin
        s1_size_q       <= in_state_i.size;
        s1_key_needed_q <= !s0_ctl.bypass;
      end
      if (s2_data_en) begin
        s2_size_q       <= s1_size_q;
        s2_key_needed_q <= s1_key_needed_q;
      end
      if (s3_data_en) begin
        s3_size_q       <= s2_size_q;
        s3_key_needed_q <= s2_key_needed_q;
      end
      if (s4_data_en) begin
        s4_size_q <= s3_size_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bank clock gates: one per bank and stage
  // ---------------------------------------------------------------------------------------------
  jice_clk_gate u_s1_data_cg (
    .clk_i    (clk_i),
    .en_i     (s1_data_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s1_data_clk)
  );
  jice_clk_gate u_s1_key_cg (
    .clk_i    (clk_i),
    .en_i     (s1_key_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s1_key_clk)
  );
  jice_clk_gate u_s2_data_cg (
    .clk_i    (clk_i),
    .en_i     (s2_data_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s2_data_clk)
  );
  jice_clk_gate u_s2_key_cg (
    .clk_i    (clk_i),
    .en_i     (s2_key_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s2_key_clk)
  );
  jice_clk_gate u_s3_data_cg (
    .clk_i    (clk_i),
    .en_i     (s3_data_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s3_data_clk)
  );
  jice_clk_gate u_s3_key_cg (
    .clk_i    (clk_i),
    .en_i     (s3_key_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s3_key_clk)
  );
  jice_clk_gate u_s4_data_cg (
    .clk_i    (clk_i),
    .en_i     (s4_data_clk_en),
    .test_en_i(test_en_i),
    .clk_o    (s4_data_clk)
  );
  if (KeyOut) begin : g_s4_key_cg
    jice_clk_gate u_s4_key_cg (
      .clk_i    (clk_i),
      .en_i     (s4_key_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (s4_key_clk)
    );
  end else begin : g_no_s4_key_cg
    assign s4_key_clk = 1'b0;
    logic unused_s4_key_clk_en;
    assign unused_s4_key_clk_en = s4_key_clk_en;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: isomorphic map into GF((2^4)^2) and the norm d (data bytes and SubWord input)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : s1_logic
    s1_data_d     = '0;
    s1_key_sbox_d = '0;
    s1_key_win_d  = '0;
    if (s1_data_en) begin
      for (int unsigned b = 0; b < 16; b++) begin
        s1_data_d[b] = s0_ctl.bypass ? {in_state_i.data[8*b+:8], 4'h0} :
          jice_aes_sbox_s1(in_state_i.data[8*b+:8]);
      end
    end
    if (s1_key_en) begin
      for (int unsigned b = 0; b < 4; b++) begin
        s1_key_sbox_d[b] = jice_aes_sbox_s1(in_state_i.sub_word_in[8*b+:8]);
      end
      s1_key_win_d = in_state_i.key_win[WinWords-1:0];
    end
  end

  always_ff @(posedge s1_data_clk) begin
    s1_data_q <= s1_data_d;
  end
  always_ff @(posedge s1_key_clk) begin
    s1_key_sbox_q <= s1_key_sbox_d;
    s1_key_win_q  <= s1_key_win_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: inversion of d in GF(2^4); {ah, ah ^ al} (or a bypassed byte) pass through
  // ---------------------------------------------------------------------------------------------
  always_comb begin : s2_logic
    s2_data_d     = '0;
    s2_key_sbox_d = '0;
    s2_key_win_d  = '0;
    if (s2_data_en) begin
      for (int unsigned b = 0; b < 16; b++) begin
        s2_data_d[b] = jice_aes_sbox_s2(s1_data_q[b]);
      end
    end
    if (s2_key_en) begin
      for (int unsigned b = 0; b < 4; b++) begin
        s2_key_sbox_d[b] = jice_aes_sbox_s2(s1_key_sbox_q[b]);
      end
      s2_key_win_d = s1_key_win_q;
    end
  end

  always_ff @(posedge s2_data_clk) begin
    s2_data_q <= s2_data_d;
  end
  always_ff @(posedge s2_key_clk) begin
    s2_key_sbox_q <= s2_key_sbox_d;
    s2_key_win_q  <= s2_key_win_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: products by d^-1, inverse map fused with the affine transform
  // ---------------------------------------------------------------------------------------------
  always_comb begin : s3_logic
    s3_data_d     = '0;
    s3_sub_word_d = '0;
    s3_key_win_d  = '0;
    if (s3_data_en) begin
      for (int unsigned b = 0; b < 16; b++) begin
        s3_data_d[8*b+:8] = s2_ctl.bypass ? s2_data_q[b][11:4] : jice_aes_sbox_s3(s2_data_q[b]);
      end
    end
    if (s3_key_en) begin
      for (int unsigned b = 0; b < 4; b++) begin
        s3_sub_word_d[8*b+:8] = jice_aes_sbox_s3(s2_key_sbox_q[b]);
      end
      s3_key_win_d = s2_key_win_q;
    end
  end

  always_ff @(posedge s3_data_clk) begin
    s3_data_q <= s3_data_d;
  end
  always_ff @(posedge s3_key_clk) begin
    s3_sub_word_q <= s3_sub_word_d;
    s3_key_win_q  <= s3_key_win_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: ShiftRows, MixColumns, AddRoundKey; key step of this round
  // ---------------------------------------------------------------------------------------------
  always_comb begin : s4_key_logic
    s3_key_win_full               = '0;
    s3_key_win_full[WinWords-1:0] = s3_key_win_q;
    s4_kstep = jice_aes_key_step(s3_key_win_full, s3_sub_word_q, s3_size_oh, s3_ctl.key);
    s4_key_win_d     = '0;
    s4_sub_word_in_d = '0;
    if (s4_key_en) begin
      s4_key_win_d     = s4_kstep.key_win[WinWords-1:0];
      s4_sub_word_in_d = s4_kstep.sub_word_in;
    end
  end

  always_comb begin : s4_data_logic
    logic [127:0] shifted;
    logic [127:0] mixed;
    shifted   = jice_aes_shift_rows(s3_data_q);
    mixed     = s3_ctl.last ? shifted : jice_aes_mix_columns(shifted);
    s4_data_d = '0;
    if (s4_data_en) begin
      s4_data_d = s3_ctl.bypass ? s3_data_q : (mixed ^ s4_kstep.rk);
    end
  end

  always_ff @(posedge s4_data_clk) begin
    s4_data_q <= s4_data_d;
  end
  if (KeyOut) begin : g_s4_key
    always_ff @(posedge s4_key_clk) begin
      s4_key_win_q     <= s4_key_win_d;
      s4_sub_word_in_q <= s4_sub_word_in_d;
    end
  end else begin : g_no_s4_key
    assign s4_key_win_q     = '0;
    assign s4_sub_word_in_q = '0;
    logic unused_s4_key;
    assign unused_s4_key = (^s4_key_win_d) ^ (^s4_sub_word_in_d) ^ s4_key_clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : outputs
    out_valid_o                       = s4_valid_q;
    out_active_o                      = s4_active_q;
    out_meta_o                        = s4_meta_q;
    out_round_o                       = s4_round;
    out_state_o                       = '0;
    out_state_o.data                  = s4_data_q;
    out_state_o.key_win[WinWords-1:0] = s4_key_win_q;
    out_state_o.sub_word_in           = s4_sub_word_in_q;
    out_state_o.size                  = s4_size_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(KeySizesNonzero_A, KeySizes != 3'b000,
                      "Cfg.AesKeySizes must enable a key size")
  `JICE_STATIC_ASSERT(MetaWidth_A, MetaWidth >= 1, "MetaWidth must be at least 1")
  `JICE_STATIC_ASSERT(IsoMap_A, jice_aes_iso_ok(), "S-box isomorphism is not a field map")
  `JICE_STATIC_ASSERT(KeyCtl_A, jice_aes_rctl_ok(), "key schedule look-ahead out of range")

  `JICE_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `JICE_ASSERT_KNOWN(KeyPurgeKnown_A, key_purge_i)
  `JICE_ASSERT_ONEHOT0(S0SizeOneHot_A, s0_size_oh)
  `JICE_ASSERT_ONEHOT0(S3SizeOneHot_A, s3_size_oh)
  // An active block carries a configured key size through every stage
  `JICE_ASSERT(S0SizeBuilt_A, in_valid_i && in_active_i |-> |s0_size_oh)
  `JICE_ASSERT(S3SizeBuilt_A, s3_valid_q && s3_active_q |-> |s3_size_oh)

`ifndef JICE_NO_ASSERT
  // After a purge, a bank holds key material only for the active block that occupies its
  // stage and still needs it; every other bank is zero. The stage-4 key state is needed when
  // the round was a key round of the block and not its last one.
  logic chk_s4_key_needed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_s4_key_needed_q <= 1'b0;
    end else if (s4_data_en) begin
      chk_s4_key_needed_q <= s3_key_needed_q && !s3_ctl.last;
    end
  end

  logic s1_live;
  logic s2_live;
  logic s3_live;
  logic s4_live;
  logic s1_key_zero;
  logic s2_key_zero;
  logic s3_key_zero;
  logic s4_key_zero;
  assign s1_live     = s1_valid_q && s1_active_q;
  assign s2_live     = s2_valid_q && s2_active_q;
  assign s3_live     = s3_valid_q && s3_active_q;
  assign s4_live     = s4_valid_q && s4_active_q;
  assign s1_key_zero = (s1_key_sbox_q == '0) && (s1_key_win_q == '0);
  assign s2_key_zero = (s2_key_sbox_q == '0) && (s2_key_win_q == '0);
  assign s3_key_zero = (s3_sub_word_q == '0) && (s3_key_win_q == '0);
  assign s4_key_zero = (s4_sub_word_in_q == '0) && (s4_key_win_q == '0);

  `JICE_ASSERT(PurgeS1Data_A, key_purge_i |=> s1_live || s1_data_q == '0)
  `JICE_ASSERT(PurgeS2Data_A, key_purge_i |=> s2_live || s2_data_q == '0)
  `JICE_ASSERT(PurgeS3Data_A, key_purge_i |=> s3_live || s3_data_q == '0)
  `JICE_ASSERT(PurgeS4Data_A, key_purge_i |=> s4_live || s4_data_q == '0)
  `JICE_ASSERT(PurgeS1Key_A, key_purge_i |=> (s1_live && s1_key_needed_q) || s1_key_zero)
  `JICE_ASSERT(PurgeS2Key_A, key_purge_i |=> (s2_live && s2_key_needed_q) || s2_key_zero)
  `JICE_ASSERT(PurgeS3Key_A, key_purge_i |=> (s3_live && s3_key_needed_q) || s3_key_zero)
  `JICE_ASSERT(PurgeS4Key_A, key_purge_i |=> (s4_live && chk_s4_key_needed_q) || s4_key_zero)
`endif

endmodule : jice_aes_round
