// Formal wrapper of the crypto core's GHASH side for the pending-FIFO room bound (crypto core
// document, "Credits and FIFO depths": the look-aside pending FIFO of PendDepth = LendBurst + 1 + q
// entries needs no admission credit), for SymbiYosys through read_slang with the clock free
// (multiclock: the FIFO entries, look-ahead entries and lent-slot register are clock-gated banks).
// The logic of the bound is instantiated as jice_gcm_core connects it: the pending FIFO
// (jice_fifo, Depth PendDepth), the lent-slot unit (jice_gcm_lend, LendLimit = PendDepth - q,
// offered below that fill level) and jice_ghash (priority inline, lent, look-aside). test_en_i
// low.
//
// Free inputs: a block leaving the AES in each cycle for one stream at most (la_arr_i into the
// pending FIFO, inl_arr_i straight to GHASH; OneArrival_M: the AES output is one block per
// cycle), their data and first/last flags, both streams' H powers, both lenders' requests and
// the purge. Assumptions, as in the core: reset first; the GHASH clock runs in every cycle
// (gate_en_i high: the core's gate is open while the pending FIFO holds a block, a slot is
// offered or a block is in flight, "Clock gating"; a closed gate is a cycle in which nothing of
// this logic moves); per stream the H powers of a hash are offered no later than its first block
// at GHASH and their valid held while refused (HpowAhead_M, HpowHold_M, asserted in simulation
// for the inline stream by dv/formal/ghash_take, for the look-aside stream by the core's H-power
// order checks); their data are free in every cycle, as they reach only the multipliers. Claim
// (PendRoom_A): a look-aside block never finds the pending FIFO full.
`include "jice_cfg_types.svh"
module jice_gcm_pend_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
  import jice_gcm_core_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam int unsigned Lanes = Cfg.GhashLanes,
  localparam int unsigned PendDepth = LendBurst + 1 + Lanes,
  localparam int unsigned LendLimit = PendDepth - Lanes,
  localparam int unsigned PendCntWidth = $clog2(PendDepth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  purge_i,
  input logic                  la_arr_i,
  input jice_ghash_blk_t       la_blk_i,
  input logic                  inl_arr_i,
  input jice_ghash_blk_t       inl_blk_i,
  input logic [NumStreams-1:0] hpow_valid_i,
  input jice_hpow_t            hpow_la_i,
  input jice_hpow_t            hpow_inl_i,
  input logic                  iv_hash_valid_i,
  input jice_ghlend_t          iv_hash_i,
  input logic                  hkey_mul_valid_i,
  input jice_ghlend_t          hkey_mul_i
);

  logic                    pend_in_ready;
  logic                    pend_out_valid;
  jice_ghash_blk_t         pend_out;
  logic [PendCntWidth-1:0] pend_count;
  logic [  NumStreams-1:0] gh_blk_valid;
  logic [  NumStreams-1:0] gh_blk_ready;
  jice_ghash_blk_t         gh_blk          [NumStreams];
  logic [  NumStreams-1:0] gh_hpow_ready;
  jice_hpow_t              gh_hpow         [NumStreams];
  logic                    lend_valid;
  logic                    lend_ready;
  jice_ghlend_t            lend;
  logic                    lend_id;

  jice_fifo #(
    .T    (jice_ghash_blk_t),
    .Depth(PendDepth)
  ) u_pend_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .flush_i    (1'b0),
    .in_valid_i (la_arr_i),
    .in_ready_o (pend_in_ready),
    .in_data_i  (la_blk_i),
    .out_valid_o(pend_out_valid),
    .out_ready_i(gh_blk_ready[StreamLookaside]),
    .out_data_o (pend_out),
    .count_o    (pend_count)
  );

  jice_gcm_lend #(
    .LendLimit   (LendLimit),
    .PendCntWidth(PendCntWidth)
  ) u_lend (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .test_en_i       (1'b0),
    .key_purge_i     (purge_i),
    .gate_en_i       (1'b1),
    .pend_count_i    (pend_count),
    .iv_hash_valid_i (iv_hash_valid_i),
    .iv_hash_ready_o (),
    .iv_hash_i       (iv_hash_i),
    .hkey_mul_valid_i(hkey_mul_valid_i),
    .hkey_mul_ready_o(),
    .hkey_mul_i      (hkey_mul_i),
    .gh_valid_o      (lend_valid),
    .gh_ready_i      (lend_ready),
    .gh_lend_o       (lend),
    .gh_id_o         (lend_id),
    .busy_o          ()
  );

  assign gh_blk_valid[StreamLookaside] = pend_out_valid;
  assign gh_blk[StreamLookaside]       = pend_out;
  assign gh_blk_valid[StreamInline]    = inl_arr_i;
  assign gh_blk[StreamInline]          = inl_blk_i;
  assign gh_hpow[StreamLookaside]      = hpow_la_i;
  assign gh_hpow[StreamInline]         = hpow_inl_i;

  jice_ghash #(
    .Cfg(Cfg)
  ) u_ghash (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .test_en_i       (1'b0),
    .purge_i         (purge_i),
    .blk_valid_i     (gh_blk_valid),
    .blk_ready_o     (gh_blk_ready),
    .blk_i           (gh_blk),
    .hpow_valid_i    (hpow_valid_i),
    .hpow_ready_o    (gh_hpow_ready),
    .hpow_i          (gh_hpow),
    .lend_valid_i    (lend_valid),
    .lend_ready_o    (lend_ready),
    .lend_i          (lend),
    .lend_id_i       (lend_id),
    .hash_valid_o    (),
    .hash_o          (),
    .lend_res_valid_o(),
    .lend_res_o      (),
    .lend_res_id_o   (),
    .busy_o          ()
  );

  // ---------------------------------------------------------------------------------------------
  // Environment: H powers of each stream no later than the first block of their hash
  // ---------------------------------------------------------------------------------------------
  logic [NumStreams-1:0] first_take;
  logic [NumStreams-1:0] hpow_take;
  logic [NumStreams-1:0] hpow_wait;
  logic [NumStreams-1:0] hpow_wait_q;
  logic [           3:0] firsts_q    [NumStreams];

  for (genvar s = 0; s < NumStreams; s++) begin : g_env
    assign first_take[s] = gh_blk_valid[s] && gh_blk_ready[s] && gh_blk[s].first;
    assign hpow_take[s]  = hpow_valid_i[s] && gh_hpow_ready[s];
    assign hpow_wait[s]  = rst_ni && hpow_valid_i[s] && !gh_hpow_ready[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        firsts_q[s]    <= '0;
        hpow_wait_q[s] <= 1'b0;
      end else begin
        firsts_q[s]    <= firsts_q[s] + 4'(first_take[s]) - 4'(hpow_take[s]);
        hpow_wait_q[s] <= hpow_wait[s];
      end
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
      OneArrival_M : assume (!(la_arr_i && inl_arr_i));
      HpowHoldLa_M : assume (!hpow_wait_q[StreamLookaside] || hpow_valid_i[StreamLookaside]);
      HpowHoldInl_M : assume (!hpow_wait_q[StreamInline] || hpow_valid_i[StreamInline]);
      HpowAheadLa_M : assume (!((gh_blk_valid[StreamLookaside] && pend_out.first) ||
                                (firsts_q[StreamLookaside] != '0)) ||
                              hpow_valid_i[StreamLookaside]);
      HpowAheadInl_M : assume (!((inl_arr_i && inl_blk_i.first) ||
                                 (firsts_q[StreamInline] != '0)) || hpow_valid_i[StreamInline]);
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      PendRoom_A : assert (!la_arr_i || pend_in_ready);
      FullPend_C : cover (pend_count == PendCntWidth'(PendDepth - 1));
    end
  end
  // verilog_format: on

endmodule : jice_gcm_pend_fv
