// Elaboration check of jice_ghash: a configuration with GhashMulStages = GhashLanes + 1 must
// stop the build. The architecture specification requires L <= q (a lane's feedback loop is q
// cycles long, so the product of a lane must be back before its next block). The configuration
// is the test's TbCfg with only GhashMulStages changed. test.conf expects the build to fail with
// the elaboration-time error of jice_ghash that names the two fields; if this module ever
// simulates, the test fails.
`include "jice_assert.svh"
module tb_jice_ghash_badparam;

  import jice_pkg::*;
  import jice_cfg_pkg::*;
  import jice_tb_cfg_pkg::*;

  localparam int unsigned Lanes = SpecGhashLanes;
  localparam int unsigned MulStages = SpecGhashLanes + 1;

  function automatic jice_cfg_t bad_cfg();
    jice_cfg_t c;
    c                = TbCfg;
    c.GhashMulStages = MulStages;
    return c;
  endfunction

  localparam jice_cfg_t BadCfg = bad_cfg();

  `JICE_STATIC_ASSERT(TbCfgMatchesSpec_A, TbCfgMatchesSpec,
                      "jice_tb_cfg_pkg: TbCfg differs from the specification's Spec* values")

  logic                clk_i;
  logic                rst_ni;
  logic [1:0]          blk_ready;
  logic [1:0]          hpow_ready;
  logic                lend_ready;
  logic [1:0]          hash_valid;
  logic [127:0]        hash;
  logic                lend_res_valid;
  logic [127:0]        lend_res;
  logic                lend_res_id;
  logic                busy;
  jice_ghash_pkg::jice_ghash_blk_t blk[2];
  logic [Lanes-1:0][127:0] hpow[2];

  assign blk[0]  = '0;
  assign blk[1]  = '0;
  assign hpow[0] = '0;
  assign hpow[1] = '0;

  jice_ghash #(
    .Cfg(BadCfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .test_en_i        (1'b0),
    .purge_i          (1'b0),
    .blk_valid_i      (2'b00),
    .blk_ready_o      (blk_ready),
    .blk_i            (blk),
    .hpow_valid_i     (2'b00),
    .hpow_ready_o     (hpow_ready),
    .hpow_i           (hpow),
    .lend_valid_i     (1'b0),
    .lend_ready_o     (lend_ready),
    .lend_i           ('0),
    .lend_id_i        (1'b0),
    .hash_valid_o     (hash_valid),
    .hash_o           (hash),
    .lend_res_valid_o (lend_res_valid),
    .lend_res_o       (lend_res),
    .lend_res_id_o    (lend_res_id),
    .busy_o           (busy)
  );

  initial begin
    clk_i  = 1'b0;
    rst_ni = 1'b0;
    $display("jice_ghash elaborated with Lanes %0d, MulStages %0d", Lanes, MulStages);
    $display("TEST FAILED: the elaboration check did not stop the build");
    $finish;
  end

endmodule : tb_jice_ghash_badparam
