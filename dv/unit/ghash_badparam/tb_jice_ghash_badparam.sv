// Elaboration check of jice_ghash: MulStages = Lanes + 1 must stop the build. The architecture
// specification requires L <= q (a lane's feedback loop is q cycles long, so the product of a
// lane must be back before its next block). test.conf expects the build to fail with an
// elaboration-time error raised in rtl/ghash; if this module ever simulates, the test fails.
module tb_jice_ghash_badparam;

  import jice_pkg::*;
  import jice_cfg_pkg::*;

  localparam int unsigned Lanes = GhashLanes;
  localparam int unsigned MulStages = GhashLanes + 1;

  logic                clk_i;
  logic                rst_ni;
  logic                blk_ready;
  logic                hpow_ready;
  logic                lend_ready;
  logic                hash_valid;
  logic [127:0]        hash;
  logic                lend_res_valid;
  logic [127:0]        lend_res;
  logic                lend_res_id;

  jice_ghash #(
    .Lanes    (Lanes),
    .MulStages(MulStages)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .blk_valid_i      (1'b0),
    .blk_ready_o      (blk_ready),
    .blk_i            ('0),
    .blk_pow_i        ('0),
    .blk_first_i      (1'b0),
    .blk_last_i       (1'b0),
    .hpow_valid_i     (1'b0),
    .hpow_ready_o     (hpow_ready),
    .hpow_i           ('0),
    .lend_valid_i     (1'b0),
    .lend_ready_o     (lend_ready),
    .lend_i           ('0),
    .lend_id_i        (1'b0),
    .hash_valid_o     (hash_valid),
    .hash_o           (hash),
    .lend_res_valid_o (lend_res_valid),
    .lend_res_o       (lend_res),
    .lend_res_id_o    (lend_res_id)
  );

  initial begin
    clk_i  = 1'b0;
    rst_ni = 1'b0;
    $display("jice_ghash elaborated with Lanes %0d, MulStages %0d", Lanes, MulStages);
    $display("TEST FAILED: the elaboration check did not stop the build");
    $finish;
  end

endmodule : tb_jice_ghash_badparam
