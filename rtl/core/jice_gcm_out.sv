// Output side of one item stream of the crypto core: the admission credits, the output-block,
// E(K,J0), job-info and hash FIFOs and the tag unit (jice_tag) of the stream.
//
// The AES has no stall, so an item of the stream is admitted only with a credit for every entry
// it will write here (adm_ok_o): an output block (TEXT), an E(K,J0) block (J0), a job-info item
// (job_last) and a hash (hash_last). A credit is taken at admission (adm_take_i) and returns when
// its entry leaves the FIFO, so every push finds room. The streams have separate credits and
// FIFOs: one stream's stalled output never stops the other.
// The hash enters the tag unit straight from GHASH when its FIFO is empty and the tag unit takes
// it; otherwise it waits in the FIFO in order.
// Latency: an output block leaves 1 cycle after its push (FIFO bypass); a job result 1 cycle
// after the hash arrives when its E(K,J0) and info entries wait (tag output register).
// Handshakes: valid/ready on oblk and jres; the pushes have no ready (credits).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_gcm_out
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned OblkDepth = 8,  // output blocks: the credit loop of a TEXT item
  parameter int unsigned JobDepth = 4,  // E(K,J0), job info and hashes: jobs or frames in flight
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // admission of an item of the stream at the core input
  /* verilator lint_off UNUSEDSIGNAL */  // the kind and the flags decide the credits
  input  jice_item_t   adm_item_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         adm_ok_o,      // a credit for every entry the item will write
  input  logic         adm_take_i,    // the item enters the AES
  // AES output of an item of the stream
  input  logic         aes_valid_i,
  input  jice_item_t   aes_item_i,
  input  logic [127:0] aes_block_i,   // keystream: E(K, J0) of a J0 item
  input  jice_oblk_t   aes_oblk_i,    // output block of a TEXT item
  // data hash of the stream from GHASH (pulse)
  input  logic         hash_valid_i,
  input  logic [127:0] hash_i,
  // output blocks
  output logic         oblk_valid_o,
  input  logic         oblk_ready_i,
  output jice_oblk_t   oblk_o,
  // job results
  output logic         jres_valid_o,
  input  logic         jres_ready_i,
  output jice_jres_t   jres_o,
  // every credit home and no result waiting
  output logic         idle_o
);

  `JICE_STATIC_ASSERT(OblkDepth_A, OblkDepth >= 2, "OblkDepth must be at least 2")
  `JICE_STATIC_ASSERT(JobDepth_A, JobDepth >= 1, "JobDepth must be at least 1")

  // -----------------------------------------------------------------------------------------------
  // Credits
  // -----------------------------------------------------------------------------------------------
  logic need_oblk;
  logic need_ekj0;
  logic need_info;
  logic need_hash;
  logic oblk_cred_avail;
  logic oblk_cred_full;
  logic ekj0_cred_avail;
  logic ekj0_cred_full;
  logic info_cred_avail;
  logic info_cred_full;
  logic hash_cred_avail;
  logic hash_cred_full;
  logic oblk_pop;
  logic ekj0_pop;
  logic info_pop;
  logic hash_pop;

  assign need_oblk = (adm_item_i.kind == ITEM_TEXT);
  assign need_ekj0 = (adm_item_i.kind == ITEM_J0);
  assign need_info = adm_item_i.job_last;
  assign need_hash = adm_item_i.hash_last;
  assign adm_ok_o  = (!need_oblk || oblk_cred_avail) && (!need_ekj0 || ekj0_cred_avail) &&
                     (!need_info || info_cred_avail) && (!need_hash || hash_cred_avail);

  jice_gcm_credit #(
    .Depth(OblkDepth)
  ) u_oblk_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (adm_take_i && need_oblk),
    .give_i (oblk_pop),
    .avail_o(oblk_cred_avail),
    .full_o (oblk_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_ekj0_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (adm_take_i && need_ekj0),
    .give_i (ekj0_pop),
    .avail_o(ekj0_cred_avail),
    .full_o (ekj0_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_info_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (adm_take_i && need_info),
    .give_i (info_pop),
    .avail_o(info_cred_avail),
    .full_o (info_cred_full)
  );

  jice_gcm_credit #(
    .Depth(JobDepth)
  ) u_hash_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (adm_take_i && need_hash),
    .give_i (hash_pop),
    .avail_o(hash_cred_avail),
    .full_o (hash_cred_full)
  );

  // -----------------------------------------------------------------------------------------------
  // FIFOs written by the AES output
  // -----------------------------------------------------------------------------------------------
  logic oblk_push;
  logic ekj0_push;
  logic info_push;
  logic oblk_in_ready;
  logic ekj0_in_ready;
  logic info_in_ready;

  assign oblk_push = aes_valid_i && (aes_item_i.kind == ITEM_TEXT);
  assign ekj0_push = aes_valid_i && (aes_item_i.kind == ITEM_J0);
  assign info_push = aes_valid_i && aes_item_i.job_last;

  jice_ram_fifo #(
    .T    (jice_oblk_t),
    .Depth(OblkDepth)
  ) u_oblk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (oblk_push),
    .in_ready_o (oblk_in_ready),
    .in_data_i  (aes_oblk_i),
    .out_valid_o(oblk_valid_o),
    .out_ready_i(oblk_ready_i),
    .out_data_o (oblk_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign oblk_pop = oblk_valid_o && oblk_ready_i;

  logic         ekj0_valid;
  logic         ekj0_ready;
  logic [127:0] ekj0;
  logic         info_valid;
  logic         info_ready;
  jice_item_t   info;

  jice_fifo #(
    .T    (logic [127:0]),
    .Depth(JobDepth)
  ) u_ekj0_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ekj0_push),
    .in_ready_o (ekj0_in_ready),
    .in_data_i  (aes_block_i),
    .out_valid_o(ekj0_valid),
    .out_ready_i(ekj0_ready),
    .out_data_o (ekj0),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_ram_fifo #(
    .T    (jice_item_t),
    .Depth(JobDepth)
  ) u_info_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (info_push),
    .in_ready_o (info_in_ready),
    .in_data_i  (aes_item_i),
    .out_valid_o(info_valid),
    .out_ready_i(info_ready),
    .out_data_o (info),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ekj0_pop = ekj0_valid && ekj0_ready;
  assign info_pop = info_valid && info_ready;

  // Hashes: straight into the tag unit when none waits, else through the FIFO in order. A hash
  // offered straight and not taken is pushed, so the tag unit sees it again, unchanged.
  logic         hash_fifo_push;
  logic         hash_fifo_in_ready;
  logic         hash_fifo_valid;
  logic [127:0] hash_fifo_out;
  logic         hash_valid;
  logic         hash_ready;
  logic [127:0] hash;

  assign hash_valid     = hash_fifo_valid || hash_valid_i;
  assign hash           = hash_fifo_valid ? hash_fifo_out : hash_i;
  assign hash_fifo_push = hash_valid_i && (hash_fifo_valid || !hash_ready);
  assign hash_pop       = hash_valid && hash_ready;

  jice_fifo #(
    .T    (logic [127:0]),
    .Depth(JobDepth)
  ) u_hash_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hash_fifo_push),
    .in_ready_o (hash_fifo_in_ready),
    .in_data_i  (hash_i),
    .out_valid_o(hash_fifo_valid),
    .out_ready_i(hash_ready),
    .out_data_o (hash_fifo_out),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_tag #(
    .Cfg(Cfg)
  ) u_tag (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ekj0_valid_i(ekj0_valid),
    .ekj0_ready_o(ekj0_ready),
    .ekj0_i      (ekj0),
    .hash_valid_i(hash_valid),
    .hash_ready_o(hash_ready),
    .hash_i      (hash),
    .info_valid_i(info_valid),
    .info_ready_o(info_ready),
    .info_i      (info),
    .jres_valid_o(jres_valid_o),
    .jres_ready_i(jres_ready_i),
    .jres_o      (jres_o)
  );

  assign idle_o = oblk_cred_full && ekj0_cred_full && info_cred_full && hash_cred_full &&
                  !jres_valid_o;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(OblkStable_A, oblk_valid_o && !oblk_ready_i |=> oblk_valid_o && $stable(oblk_o))
  `JICE_ASSERT(JresStable_A, jres_valid_o && !jres_ready_i |=> jres_valid_o && $stable(jres_o))
  // Every FIFO written behind the AES has room (credits)
  `JICE_ASSERT(OblkRoom_A, oblk_push |-> oblk_in_ready)
  `JICE_ASSERT(Ekj0Room_A, ekj0_push |-> ekj0_in_ready)
  `JICE_ASSERT(InfoRoom_A, info_push |-> info_in_ready)
  `JICE_ASSERT(HashRoom_A, hash_fifo_push |-> hash_fifo_in_ready)
  // A hash only for a job whose hash_last item was admitted: its credit is out
  `JICE_ASSERT(HashCredit_A, hash_valid_i |-> !hash_cred_full)
  `JICE_ASSERT(AesItemCredit_A, aes_valid_i && (aes_item_i.kind == ITEM_TEXT) |-> !oblk_cred_full)

endmodule : jice_gcm_out
