// Output side of one item stream of the crypto core: the admission credits, the output-block and
// job-info FIFOs and the tag unit (jice_tag, which holds each job's E(K,J0) and, once it is in,
// its hash in one entry).
//
// The AES has no stall, so an item of the stream is admitted only with a credit for every entry
// it will write here (adm_ok_o): an output block (TEXT), a tag-unit entry (J0, adm_j0_i) and a
// job-info item (job_last). A credit is taken at admission (adm_take_i) and returns when its
// entry leaves, so every push finds room. The hash needs no credit: it goes into the entry of its
// job's J0. The job info is written as its item leaves the AES, or, with InfoAtAdmit (inline
// stream), as it is admitted: a validated frame's expected ICV (adm_icv_i) then never passes the
// AES and the delay FIFO; the tag unit holds the info until the frame's hash arrives.
// The streams have separate credits and FIFOs: one stream's stalled output never stops the
// other.
// Latency: an output block leaves 1 cycle after its push (FIFO bypass); a job result 1 cycle
// after its hash arrives when its info item waits (tag unit output register).
// Handshakes: valid/ready on oblk and jres; the pushes have no ready (credits).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_gcm_out
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned OblkDepth = 8,  // output blocks: the credit loop of a TEXT item
  parameter int unsigned JobDepth = 4,  // tag-unit entries and job infos: jobs or frames in flight
  parameter bit InfoAtAdmit = 1'b0,  // job info written at admission (inline stream)
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,     // forces the tag unit's clock gates open
  input  logic         key_purge_i,   // end of a zeroize or install: zero the free tag entries
  // admission of an item of the stream at the core input
  /* verilator lint_off UNUSEDSIGNAL */  // the kind and the flags decide the credits
  input  jice_item_t   adm_item_i,
  input  logic [127:0] adm_icv_i,     // InfoAtAdmit: expected tag of a decrypting job_last item
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         adm_j0_i,      // the item's AES output is E(K, J0)
  output logic         adm_ok_o,      // a credit for every entry the item will write
  input  logic         adm_take_i,    // the item enters the AES
  // AES output of an item of the stream
  input  logic         aes_valid_i,
  input  logic         aes_j0_i,      // the output is E(K, J0)
  /* verilator lint_off UNUSEDSIGNAL */  // with InfoAtAdmit only the kind is used
  input  jice_item_t   aes_item_i,
  /* verilator lint_on UNUSEDSIGNAL */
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
  `JICE_STATIC_ASSERT(JobDepth_A, JobDepth >= 2, "JobDepth must be at least 2")

  // -----------------------------------------------------------------------------------------------
  // Credits
  // -----------------------------------------------------------------------------------------------
  logic need_oblk;
  logic need_entry;
  logic need_info;
  logic oblk_cred_avail;
  logic oblk_cred_full;
  logic entry_cred_avail;
  logic entry_cred_full;
  logic info_cred_avail;
  logic info_cred_full;
  logic oblk_pop;
  logic entry_free;
  logic info_pop;

  assign need_oblk  = (adm_item_i.kind == ITEM_TEXT);
  assign need_entry = adm_j0_i;
  assign need_info  = adm_item_i.job_last;
  assign adm_ok_o   = (!need_oblk || oblk_cred_avail) && (!need_entry || entry_cred_avail) &&
                      (!need_info || info_cred_avail);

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
  ) u_entry_cred (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (adm_take_i && need_entry),
    .give_i (entry_free),
    .avail_o(entry_cred_avail),
    .full_o (entry_cred_full)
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

  // -----------------------------------------------------------------------------------------------
  // FIFOs written by the AES output
  // -----------------------------------------------------------------------------------------------
  logic oblk_push;
  logic enc_j0_push;
  logic info_push;
  logic oblk_in_ready;
  logic info_in_ready;

  assign oblk_push = aes_valid_i && (aes_item_i.kind == ITEM_TEXT);
  jice_item_t info_in;

  assign enc_j0_push = aes_valid_i && aes_j0_i;

  if (InfoAtAdmit) begin : g_info_admit
    assign info_push = adm_take_i && need_info;
    always_comb begin : p_info_in
      info_in = adm_item_i;
      if (adm_item_i.dir) begin
        info_in.kind = ITEM_TAG;
        info_in.data = adm_icv_i;
      end
    end
  end else begin : g_info_aes
    assign info_push = aes_valid_i && aes_item_i.job_last;
    assign info_in   = aes_item_i;
  end

  jice_gcm_fifo #(
    .T    (jice_oblk_t),
    .Depth(OblkDepth)
  ) u_oblk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (oblk_push),
    .in_ready_o (oblk_in_ready),
    .in_data_i  (aes_oblk_i),
    .out_valid_o(oblk_valid_o),
    .out_ready_i(oblk_ready_i),
    .out_data_o (oblk_o)
  );

  assign oblk_pop = oblk_valid_o && oblk_ready_i;

  logic       info_valid;
  logic       info_ready;
  jice_item_t info;

  jice_gcm_fifo #(
    .T    (jice_item_t),
    .Depth(JobDepth)
  ) u_info_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (info_push),
    .in_ready_o (info_in_ready),
    .in_data_i  (info_in),
    .out_valid_o(info_valid),
    .out_ready_i(info_ready),
    .out_data_o (info)
  );

  assign info_pop = info_valid && info_ready;

  logic tag_idle;

  jice_tag #(
    .Cfg  (Cfg),
    .Depth(JobDepth)
  ) u_tag (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .enc_j0_valid_i(enc_j0_push),
    .enc_j0_i      (aes_block_i),
    .hash_valid_i(hash_valid_i),
    .hash_i      (hash_i),
    .info_valid_i(info_valid),
    .info_ready_o(info_ready),
    .info_i      (info),
    .jres_valid_o(jres_valid_o),
    .jres_ready_i(jres_ready_i),
    .jres_o      (jres_o),
    .entry_free_o(entry_free),
    .idle_o      (tag_idle)
  );

  assign idle_o = oblk_cred_full && entry_cred_full && info_cred_full && tag_idle;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(OblkStable_A, oblk_valid_o && !oblk_ready_i |=> oblk_valid_o && $stable(oblk_o))
  // Every FIFO written behind the AES has room (credits)
  `JICE_ASSERT(OblkRoom_A, oblk_push |-> oblk_in_ready)
  `JICE_ASSERT(InfoRoom_A, info_push |-> info_in_ready)
  // A J0 leaving the AES holds an entry credit; a hash comes only for a job whose J0 was admitted
  `JICE_ASSERT(EncJ0Credit_A, enc_j0_push |-> !entry_cred_full)
  `JICE_ASSERT(HashCredit_A, hash_valid_i |-> !entry_cred_full)
  `JICE_ASSERT(AesItemCredit_A, aes_valid_i && (aes_item_i.kind == ITEM_TEXT) |-> !oblk_cred_full)

endmodule : jice_gcm_out
