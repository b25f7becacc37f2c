// Formal wrapper of jice_ghash for the inline GHASH take (crypto core document, "GHASH and the
// lent slots": GHASH takes every inline block in the cycle it leaves the AES, so the inline
// stream needs no pending FIFO), for SymbiYosys through read_slang with the clock free
// (multiclock: the look-ahead entries and power registers are clock-gated banks). test_en_i low.
//
// Every input is free: both streams' blocks and flags, both streams' H powers, the lent slots and
// the purge. Assumptions on the inline stream only, each also asserted in the crypto core's
// simulation by jice_ghash_take_sva, where the core drives them: reset in the first step; a
// refused H-power offer holds valid and data (HpowHold_M); the H powers of a hash are offered no
// later than its first block (HpowAhead_M: while a first block is offered, or a first block was
// taken whose powers have not been taken yet, hpow_valid_i is high). Claim (InlTake_A): an
// offered inline block is always taken (blk_ready_o of the inline stream high with its valid).
// The look-aside stream and the lent slots need no assumption: the inline block has priority.
// jice_ghash_take_sva.sv holds the same properties as concurrent SVA for Verilator.
`include "jice_cfg_types.svh"
module jice_ghash_take_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  purge_i,
  input logic [NumStreams-1:0] blk_valid_i,
  input jice_ghash_blk_t       blk_la_i,
  input jice_ghash_blk_t       blk_inl_i,
  input logic [NumStreams-1:0] hpow_valid_i,
  input jice_hpow_t            hpow_la_i,
  input jice_hpow_t            hpow_inl_i,
  input logic                  lend_valid_i,
  input jice_ghlend_t          lend_i,
  input logic                  lend_id_i
);

  logic [NumStreams-1:0] blk_ready;
  logic [NumStreams-1:0] hpow_ready;
  jice_ghash_blk_t       blk        [NumStreams];
  jice_hpow_t            hpow       [NumStreams];

  assign blk[StreamLookaside]  = blk_la_i;
  assign blk[StreamInline]     = blk_inl_i;
  assign hpow[StreamLookaside] = hpow_la_i;
  assign hpow[StreamInline]    = hpow_inl_i;

  jice_ghash #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .test_en_i       (1'b0),
    .purge_i         (purge_i),
    .blk_valid_i     (blk_valid_i),
    .blk_ready_o     (blk_ready),
    .blk_i           (blk),
    .hpow_valid_i    (hpow_valid_i),
    .hpow_ready_o    (hpow_ready),
    .hpow_i          (hpow),
    .lend_valid_i    (lend_valid_i),
    .lend_ready_o    (),
    .lend_i          (lend_i),
    .lend_id_i       (lend_id_i),
    .hash_valid_o    (),
    .hash_o          (),
    .lend_res_valid_o(),
    .lend_res_o      (),
    .lend_res_id_o   (),
    .busy_o          ()
  );

  // ---------------------------------------------------------------------------------------------
  // Environment of the inline stream
  // ---------------------------------------------------------------------------------------------
  logic       inl_take;  // an inline block taken
  logic       first_take;  // a first inline block taken
  logic       hpow_take;  // inline H powers taken
  logic [2:0] firsts_d;  // first blocks taken whose powers have not been taken
  logic [2:0] firsts_q;
  logic       hpow_wait;  // an inline H-power offer refused outside reset
  logic       hpow_wait_q;
  jice_hpow_t hpow_q;

  assign inl_take   = blk_valid_i[StreamInline] && blk_ready[StreamInline];
  assign first_take = inl_take && blk_inl_i.first;
  assign hpow_take  = hpow_valid_i[StreamInline] && hpow_ready[StreamInline];
  assign firsts_d   = firsts_q + 3'(first_take) - 3'(hpow_take);
  assign hpow_wait  = rst_ni && hpow_valid_i[StreamInline] && !hpow_ready[StreamInline];

  // The last cycle's wait in registers that the reset clears (rather than $past): with the clock
  // free a reset pulse may fall between two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firsts_q    <= '0;
      hpow_wait_q <= 1'b0;
      hpow_q      <= '0;
    end else begin
      firsts_q    <= firsts_d;
      hpow_wait_q <= hpow_wait;
      hpow_q      <= hpow_inl_i;
    end
  end

  // The initializer marks the first step of the proof (formal only)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      HpowHold_M : assume (!hpow_wait_q || (hpow_valid_i[StreamInline] && hpow_inl_i == hpow_q));
      HpowAhead_M : assume (!((blk_valid_i[StreamInline] && blk_inl_i.first) || (firsts_q != '0))
                            || hpow_valid_i[StreamInline]);
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      InlTake_A : assert (!blk_valid_i[StreamInline] || blk_ready[StreamInline]);
      // Lemma: the powers of at most q first blocks are outstanding (the look-ahead holds q - 1)
      FirstsRange_A : assert (firsts_q <= 3'(Cfg.GhashLanes));
      // Reachability (cover run): the look-ahead full of an inline hash while a block arrives
      Full_C : cover (blk_valid_i[StreamInline] &&
                      (u_dut.g_stream[StreamInline].u_lookahead.cnt_q ==
                       Cfg.GhashLanes - 1) && !u_dut.g_stream[StreamInline].u_lookahead.done_held);
    end
  end
  // verilog_format: on

endmodule : jice_ghash_take_fv
