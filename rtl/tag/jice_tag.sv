// Tag unit: joins E(K,J0), the data hash and the job's last item into one job result.
//
// Per job, in job order: the info item (job_last: ITEM_LEN for encryption and GMAC, ITEM_TAG with
// the expected tag for decryption, ITEM_END for a job without crypto work) and, unless the item
// is ITEM_END, one E(K,J0) block and one hash. Tag = hash XOR E(K,J0), cut to tag_len bytes
// (the first bytes of the block), returned in bus order with the bytes past tag_len zero, for
// encryption and GMAC jobs that end with ST_OK. A decryption compares the computed and the
// expected tag over tag_len bytes: the XOR of all 16 bytes is masked and OR-reduced in one
// fixed cycle, whatever the data or the position of a difference; a mismatch gives ST_AUTH_FAIL
// unless the job already carries an error status, which wins. Decryption results carry no tag.
// Latency: jres_valid_o one cycle after the join (output register); one job per cycle.
// Handshakes: valid/ready on all ports; the three inputs are taken in the same cycle.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_tag
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // E(K,J0), block order
  input  logic         ekj0_valid_i,
  output logic         ekj0_ready_o,
  input  logic [127:0] ekj0_i,
  // final GHASH of the job, block order
  input  logic         hash_valid_i,
  output logic         hash_ready_o,
  input  logic [127:0] hash_i,
  // last item of the job
  input  logic         info_valid_i,
  output logic         info_ready_o,
  input  jice_item_t   info_i,
  // job result
  output logic         jres_valid_o,
  input  logic         jres_ready_i,
  output jice_jres_t   jres_o
);

  logic         has_crypto;
  logic         join_valid;
  logic         join_ready;
  logic         go;
  logic [127:0] tag_blk;
  logic [127:0] tag_mask;
  logic         mismatch;
  jice_jres_t   jres_d;

  // A job without J0 and hash items ends with ITEM_END
  assign has_crypto   = (info_i.kind != ITEM_END);
  assign join_valid   = info_valid_i && (!has_crypto || (ekj0_valid_i && hash_valid_i));
  assign go           = join_valid && join_ready;
  assign info_ready_o = go;
  assign ekj0_ready_o = go && has_crypto;
  assign hash_ready_o = go && has_crypto;

  // Byte b of the block (bits [127-8b -: 8]) is part of the tag for b < tag_len
  always_comb begin : p_mask
    for (int unsigned b = 0; b < BlockBytes; b++) begin
      tag_mask[127-8*b-:8] = (5'(b) < info_i.tag_len) ? 8'hff : 8'h00;
    end
  end

  // Constant-time compare: all 16 bytes are XORed, masked and OR-reduced in the same cycle
  assign tag_blk  = hash_i ^ ekj0_i;
  assign mismatch = |((tag_blk ^ info_i.data) & tag_mask);

  always_comb begin : p_result
    jres_d         = '0;
    jres_d.job     = info_i.job;
    jres_d.detail  = info_i.detail;
    jres_d.tag_len = info_i.tag_len;
    jres_d.status  = info_i.status;
    if (info_i.status == ST_OK) begin
      if (has_crypto && info_i.dir && mismatch) begin
        jres_d.status = ST_AUTH_FAIL;
      end
      if (has_crypto && !info_i.dir) begin
        jres_d.tag = jice_bswap128(tag_blk & tag_mask);
      end
    end
  end

  jice_spill_reg #(
    .T(jice_jres_t)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (join_valid),
    .in_ready_o (join_ready),
    .in_data_i  (jres_d),
    .out_valid_o(jres_valid_o),
    .out_ready_i(jres_ready_i),
    .out_data_o (jres_o)
  );

  // Handshakes of the sources and the formatter contract on the info item
  `JICE_ASSERT(EkjStable_A, ekj0_valid_i && !ekj0_ready_o |=> ekj0_valid_i && $stable(ekj0_i))
  `JICE_ASSERT(HashStable_A, hash_valid_i && !hash_ready_o |=> hash_valid_i && $stable(hash_i))
  `JICE_ASSERT(InfoStable_A, info_valid_i && !info_ready_o |=> info_valid_i && $stable(info_i))
  `JICE_ASSERT(InfoLast_A, info_valid_i |-> info_i.job_last)
  logic info_kind_ok;  // kinds that carry job_last
  assign info_kind_ok = (info_i.kind == ITEM_LEN) || (info_i.kind == ITEM_TAG) ||
                        (info_i.kind == ITEM_END);
  `JICE_ASSERT(InfoKind_A, info_valid_i |-> info_kind_ok)
  `JICE_ASSERT(EndStatus_A, info_valid_i && (info_i.kind == ITEM_END) |-> (info_i.status != ST_OK))
  `JICE_ASSERT(TagKind_A, info_valid_i && (info_i.kind == ITEM_TAG) |-> info_i.dir)
  // Every job with crypto work carries a tag length of SP 800-38D: 4, 8 or 12..16 bytes
  `JICE_ASSERT(TagLenLegal_A, info_valid_i && has_crypto |-> jice_tag_len_ok(info_i.tag_len))
  `JICE_ASSERT(OutStable_A, jres_valid_o && !jres_ready_i |=> jres_valid_o && $stable(jres_o))

endmodule : jice_tag
