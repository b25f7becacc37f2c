// Directed unit test of jice_tag's joins (crypto core specification, "Tag unit"): GCM and CMAC
// entries in one job order, GCM hashes in order, CMAC MACs in any order by job tag, and the job
// check at the join. Expected values from the specification's definition: tag = the first
// tag_len bytes of E(K,J0) XOR hash (0 XOR MAC for CMAC), bus order, the rest zero; a verify
// result carries ST_OK or ST_AUTH_FAIL and a zero tag; a join of an info with another job's entry
// (job tag, or a LEN info on a CMAC entry) gives ST_JOB_ERR and a zero tag. The mismatch phase
// turns the assertions off ($assertoff), since JoinJob_A reports exactly that sender fault; every
// other phase runs with all assertions on. Watchdog on every wait. Plusargs: none.
`include "jice_assert.svh"
module tb_jice_tag_join;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_tb_cfg_pkg::*;

  `JICE_CFG_TYPEDEFS(TbCfg)

  localparam int unsigned Depth = 8;
  localparam int unsigned JobTagWidth = jice_job_tag_width(TbCfg);
  localparam int unsigned WaitLimit = 100;

  logic                   clk_i;
  logic                   rst_ni;
  logic                   enc_j0_valid;
  logic [127:0]           enc_j0;
  logic [JobTagWidth-1:0] enc_j0_job;
  logic                   enc_j0_cmac;
  logic                   hash_valid;
  logic [127:0]           hash;
  logic                   mac_valid;
  logic [JobTagWidth-1:0] mac_job;
  logic [127:0]           mac;
  logic                   info_valid;
  logic                   info_ready;
  jice_item_t             info;
  logic                   jres_valid;
  jice_jres_t             jres;
  logic                   entry_free;
  logic                   idle;

  jice_tag #(
    .Cfg  (TbCfg),
    .Depth(Depth)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .test_en_i     (1'b0),
    .key_purge_i   (1'b0),
    .enc_j0_valid_i(enc_j0_valid),
    .enc_j0_i      (enc_j0),
    .enc_j0_job_i  (enc_j0_job),
    .enc_j0_cmac_i (enc_j0_cmac),
    .hash_valid_i  (hash_valid),
    .hash_i        (hash),
    .mac_valid_i   (mac_valid),
    .mac_job_i     (mac_job),
    .mac_i         (mac),
    .info_valid_i  (info_valid),
    .info_ready_o  (info_ready),
    .info_i        (info),
    .jres_valid_o  (jres_valid),
    .jres_ready_i  (1'b1),
    .jres_o        (jres),
    .entry_free_o  (entry_free),
    .idle_o        (idle)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  int unsigned errors = 0;
  int unsigned n_res = 0;
  jice_jres_t  exp_q[$];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0t: %s", $time, msg);
  endfunction

  function automatic bit [127:0] bus_tag(bit [127:0] blk, int unsigned len);
    bit [127:0] t;
    t = '0;
    for (int unsigned i = 0; i < len; i++) t[8*i+:8] = blk[127-8*i-:8];
    return t;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && jres_valid) begin
      n_res++;
      if (exp_q.size() == 0) begin
        fail("result without a job");
      end else begin
        jice_jres_t e;
        e = exp_q.pop_front();
        if (jres !== e) begin
          fail($sformatf(
               "job %0d: got %s tag %h len %0d, expected %s tag %h len %0d",
               e.job,
               jres.status.name(),
               jres.tag,
               jres.tag_len,
               e.status.name(),
               e.tag,
               e.tag_len
               ));
        end
      end
    end
  end

  task automatic entry(int unsigned job, bit cmac_i, bit [127:0] e);
    enc_j0_valid <= 1'b1;
    enc_j0       <= cmac_i ? '0 : e;
    enc_j0_job   <= JobTagWidth'(job);
    enc_j0_cmac  <= cmac_i;
    @(posedge clk_i);
    enc_j0_valid <= 1'b0;
  endtask

  task automatic give_hash(bit [127:0] h);
    hash_valid <= 1'b1;
    hash       <= h;
    @(posedge clk_i);
    hash_valid <= 1'b0;
  endtask

  task automatic give_mac(int unsigned job, bit [127:0] m);
    mac_valid <= 1'b1;
    mac_job   <= JobTagWidth'(job);
    mac       <= m;
    @(posedge clk_i);
    mac_valid <= 1'b0;
  endtask

  // Offer the info item and wait for the join; the expected result goes in order
  task automatic join_job(int unsigned job, jice_item_kind_e kind, bit dir, int unsigned len,
                          bit [127:0] expected, jice_status_e st, bit [127:0] tag);
    jice_jres_t e;
    int unsigned n;
    info_valid    <= 1'b1;
    info          <= '0;
    info.kind     <= kind;
    info.job      <= JobTagWidth'(job);
    info.dir      <= dir;
    info.tag_len  <= 5'(len);
    info.job_last <= 1'b1;
    info.data     <= expected;
    info.status   <= ST_OK;
    e         = '0;
    e.job     = JobTagWidth'(job);
    e.status  = st;
    e.tag_len = 5'(len);
    e.tag     = tag;
    exp_q.push_back(e);
    n = 0;
    @(posedge clk_i);
    while (!info_ready) begin
      @(posedge clk_i);
      if (++n > WaitLimit) begin
        $display("ERROR: watchdog, job %0d never joined", job);
        $display("TEST FAILED");
        $finish;
      end
    end
    info_valid <= 1'b0;
  endtask

  initial begin
    bit [127:0] e1;
    bit [127:0] h1;
    bit [127:0] m5;
    bit [127:0] m7;
    bit [127:0] m8;
    bit [127:0] e6;
    bit [127:0] h6;
    bit [127:0] forged;
    int unsigned n;
    e1 = {$urandom(), $urandom(), $urandom(), $urandom()};
    h1 = {$urandom(), $urandom(), $urandom(), $urandom()};
    m5 = {$urandom(), $urandom(), $urandom(), $urandom()};
    m7 = {$urandom(), $urandom(), $urandom(), $urandom()};
    m8 = {$urandom(), $urandom(), $urandom(), $urandom()};
    e6 = {$urandom(), $urandom(), $urandom(), $urandom()};
    h6 = {$urandom(), $urandom(), $urandom(), $urandom()};
    enc_j0_valid = 1'b0;
    hash_valid   = 1'b0;
    mac_valid    = 1'b0;
    info_valid   = 1'b0;
    info         = '0;
    rst_ni       = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // A GCM job: E(K,J0) XOR hash, 16 bytes
    entry(1, 1'b0, e1);
    give_hash(h1);
    join_job(1, ITEM_LEN, 1'b0, 16, '0, ST_OK, bus_tag(e1 ^ h1, 16));
    // CMAC 5, GCM 6, CMAC 7, CMAC 8 in job order; MACs in the order 7, 8, 5, the hash of 6
    // between them; generate with a 1-byte MAC, GCM, verify with 16 bytes, forged 9-byte verify
    entry(5, 1'b1, '1);
    entry(6, 1'b0, e6);
    entry(7, 1'b1, '1);
    entry(8, 1'b1, '1);
    give_mac(7, m7);
    give_mac(8, m8);
    give_hash(h6);
    give_mac(5, m5);
    forged = m8 ^ (128'h1 << (127 - 8 * 4));
    join_job(5, ITEM_CMAC, 1'b0, 1, '0, ST_OK, bus_tag(m5, 1));
    join_job(6, ITEM_LEN, 1'b0, 16, '0, ST_OK, bus_tag(e6 ^ h6, 16));
    join_job(7, ITEM_TAG, 1'b1, 16, m7, ST_OK, '0);
    join_job(8, ITEM_TAG, 1'b1, 9, forged, ST_AUTH_FAIL, '0);
    // A MAC for the head entry arriving while its info waits: joined from the entry
    entry(9, 1'b1, '1);
    fork
      join_job(9, ITEM_CMAC, 1'b0, 16, '0, ST_OK, bus_tag(m5 ^ m7, 16));
      begin
        repeat (3) @(posedge clk_i);
        give_mac(9, m5 ^ m7);
      end
    join
    repeat (3) @(posedge clk_i);
    if (exp_q.size() != 0) fail($sformatf("%0d results missing", exp_q.size()));

    // Job check: an info with another job's tag, and a LEN info on a CMAC entry, end with
    // ST_JOB_ERR and a zero tag (JoinJob_A reports the fault: assertions off for this phase)
    $assertoff;
    entry(10, 1'b0, e1);
    give_hash(h1);
    join_job(11, ITEM_LEN, 1'b0, 16, '0, ST_JOB_ERR, '0);
    entry(12, 1'b1, '1);
    give_mac(12, m5);
    join_job(12, ITEM_LEN, 1'b0, 16, '0, ST_JOB_ERR, '0);
    entry(13, 1'b0, e1);
    give_hash(h1);
    join_job(13, ITEM_CMAC, 1'b0, 4, '0, ST_JOB_ERR, '0);
    repeat (3) @(posedge clk_i);
    $asserton;
    // The unit goes on with the next job as usual
    entry(14, 1'b0, e6);
    give_hash(h6);
    join_job(14, ITEM_LEN, 1'b0, 12, '0, ST_OK, bus_tag(e6 ^ h6, 12));
    n = 0;
    while (!idle) begin
      @(posedge clk_i);
      if (++n > WaitLimit) begin
        $display("ERROR: watchdog, tag unit not idle");
        $display("TEST FAILED");
        $finish;
      end
    end
    if (exp_q.size() != 0) fail($sformatf("%0d results missing", exp_q.size()));
    $display("tag unit joins: %0d results checked", n_res);
    if (n_res != 10) fail($sformatf("%0d results, 10 expected", n_res));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule : tb_jice_tag_join
