// Tag unit of one item stream: the E(K,J0) buffer, the hash join and the job result.
//
// Per job, in job order: E(K,J0) (pushed as J0 leaves the AES; room by the caller's credit), the
// data hash (a pulse from GHASH) and the job's last item (info: ITEM_LEN for encryption and
// GMAC, ITEM_TAG with the expected tag for decryption, ITEM_END for a job without crypto work).
// E(K,J0) and the hash of a job share one entry: a hash is XORed into the oldest entry that has
// none, which then holds the tag block hash XOR E(K,J0). A job joins when its info item is
// offered and, unless it is ITEM_END, its entry holds the tag block or its hash arrives in this
// cycle (straight from GHASH into the compare). Tag = tag block cut to tag_len bytes (the first
// bytes), in bus order with the bytes past tag_len zero, for encryption and GMAC jobs that end
// with ST_OK. A decryption compares computed and expected tag over tag_len bytes: the XOR of all
// 16 bytes is masked and OR-reduced in one fixed cycle, whatever the data or the position of a
// difference; a mismatch gives ST_AUTH_FAIL unless an error status of the job wins.
// Latency: jres_valid_o one cycle after the join (two-entry output register); one job per cycle.
// Handshakes: valid/ready on info and jres; enc_j0 and hash have no ready; entry_free_o pulses
// when an entry leaves (the caller's credit). Each entry and output register bank has its own
// clock gate, open only when it loads; an entry is zeroed as its job leaves, and key_purge_i
// zeroes every entry that holds no job.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_tag
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned Depth = 4,  // entries: jobs between their J0 and their result
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,     // forces the clock gates open
  input  logic         key_purge_i,   // end of a zeroize or install: zero the free entries
  // E(K,J0) of the next job with crypto work, block order
  input  logic         enc_j0_valid_i,
  input  logic [127:0] enc_j0_i,
  // data hash of the oldest job without one, block order
  input  logic         hash_valid_i,
  input  logic [127:0] hash_i,
  // last item of the job
  input  logic         info_valid_i,
  output logic         info_ready_o,
  input  jice_item_t   info_i,
  // job result
  output logic         jres_valid_o,
  input  logic         jres_ready_i,
  output jice_jres_t   jres_o,
  // an entry left (credit return); no entry and no result held
  output logic         entry_free_o,
  output logic         idle_o
);

  `JICE_STATIC_ASSERT(DepthRange_A, Depth >= 2, "Depth must be at least 2")

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CntWidth = $clog2(Depth + 1);

  function automatic logic [PtrWidth-1:0] ptr_after(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Entries: E(K,J0), then the tag block once the hash is in
  // -----------------------------------------------------------------------------------------------
  logic [127:0]        blk_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] hash_ptr_d;  // oldest entry without its hash
  logic [PtrWidth-1:0] hash_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CntWidth-1:0] stored_d;
  logic [CntWidth-1:0] stored_q;
  logic [CntWidth-1:0] hashed_d;    // entries holding a tag block
  logic [CntWidth-1:0] hashed_q;
  logic                has_hashed;
  logic                has_crypto;
  logic                bypass;      // the arriving hash belongs to the head entry
  logic                blk_ready;
  logic                join_valid;
  logic                join_ready;
  logic                go;
  logic                pop;
  logic                hash_write;  // the arriving hash is XORed into its entry

  // A job without J0 and hash items ends with ITEM_END
  assign has_crypto   = (info_i.kind != ITEM_END);
  assign has_hashed   = (hashed_q != '0);
  assign bypass       = hash_valid_i && !has_hashed;
  assign blk_ready    = has_hashed || bypass;
  assign join_valid   = info_valid_i && (!has_crypto || blk_ready);
  assign go           = join_valid && join_ready;
  assign info_ready_o = go;
  assign pop          = go && has_crypto;
  assign hash_write   = hash_valid_i && !(bypass && pop);
  assign entry_free_o = pop;

  always_comb begin : p_pointers
    wr_ptr_d   = enc_j0_valid_i ? ptr_after(wr_ptr_q) : wr_ptr_q;
    hash_ptr_d = hash_valid_i ? ptr_after(hash_ptr_q) : hash_ptr_q;
    rd_ptr_d   = pop ? ptr_after(rd_ptr_q) : rd_ptr_q;
    stored_d   = stored_q;
    if (enc_j0_valid_i && !pop) begin
      stored_d = stored_q + 1'b1;
    end else if (pop && !enc_j0_valid_i) begin
      stored_d = stored_q - 1'b1;
    end
    hashed_d = hashed_q;
    if (hash_valid_i && !pop) begin
      hashed_d = hashed_q + 1'b1;
    end else if (pop && !hash_valid_i) begin
      hashed_d = hashed_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      hash_ptr_q <= '0;
      rd_ptr_q   <= '0;
      stored_q   <= '0;
      hashed_q   <= '0;
    end else begin
      wr_ptr_q   <= wr_ptr_d;
      hash_ptr_q <= hash_ptr_d;
      rd_ptr_q   <= rd_ptr_d;
      stored_q   <= stored_d;
      hashed_q   <= hashed_d;
    end
  end

  // An entry loads E(K,J0) or, later, its own value XOR the hash, and is zeroed as its job leaves,
  // so that no E(K,J0) or tag block of a finished job stays behind. These never meet in one
  // cycle: the leaving entry is the head, which takes no E(K,J0) (the caller's credit returns only
  // after the pop) and no hash (a hash for the head in the cycle of its pop goes straight into
  // the compare). A key purge zeroes every entry that holds no job (after a reset under traffic
  // the entries of the lost jobs still hold their E(K,J0)); live_q marks the entries of jobs.
  logic [Depth-1:0] live_d;
  logic [Depth-1:0] live_q;

  always_comb begin : p_live
    live_d = live_q;
    if (pop) begin
      live_d[rd_ptr_q] = 1'b0;
    end
    if (enc_j0_valid_i) begin
      live_d[wr_ptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    logic         load_enc_j0;
    logic         load_hash;
    logic         clear;
    logic         entry_clk;
    logic [127:0] entry_d;
    logic [127:0] entry_q;
    assign load_enc_j0 = enc_j0_valid_i && (wr_ptr_q == PtrWidth'(i));
    assign load_hash = hash_write && (hash_ptr_q == PtrWidth'(i));
    assign clear     = (pop && (rd_ptr_q == PtrWidth'(i))) || (key_purge_i && !live_q[i]);
    jice_clk_gate u_entry_cg (
      .clk_i    (clk_i),
      .en_i     (load_enc_j0 || load_hash || clear),
      .test_en_i(test_en_i),
      .clk_o    (entry_clk)
    );
    always_comb begin : p_entry
      entry_d = '0;
      if (load_enc_j0) begin
        entry_d = enc_j0_i;
      end else if (load_hash) begin
        entry_d = entry_q ^ hash_i;
      end
    end
    always_ff @(posedge entry_clk) begin
      entry_q <= entry_d;
    end
    assign blk_q[i] = entry_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Join: truncation and constant-time compare
  // -----------------------------------------------------------------------------------------------
  logic [127:0] tag_blk;
  logic [127:0] tag_mask;
  logic         mismatch;
  jice_jres_t   jres_d;

  assign tag_blk = blk_q[rd_ptr_q] ^ (has_hashed ? '0 : hash_i);

  // Byte b of the block (bits [127-8b -: 8]) is part of the tag for b < tag_len
  always_comb begin : p_mask
    for (int unsigned b = 0; b < BlockBytes; b++) begin
      tag_mask[127-8*b-:8] = (5'(b) < info_i.tag_len) ? 8'hff : 8'h00;
    end
  end

  // Constant-time compare: all 16 bytes are XORed, masked and OR-reduced in the same cycle
  assign mismatch = |((tag_blk ^ info_i.data) & tag_mask);

  always_comb begin : p_result
    jres_d         = '0;
    jres_d.job     = info_i.job;
    jres_d.detail  = info_i.detail;
    jres_d.tag_len = info_i.tag_len;
    jres_d.status  = info_i.status;
    if (info_i.status == ST_OK) begin
      // A tag length outside SP 800-38D fails closed: a mask of 0 bytes would pass any tag
      if (has_crypto && info_i.dir && (mismatch || !jice_tag_len_ok(info_i.tag_len))) begin
        jres_d.status = ST_AUTH_FAIL;
      end
      if (has_crypto && !info_i.dir) begin
        jres_d.tag = jice_bswap128(tag_blk & tag_mask);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Output register: two entries (A feeds the output, B catches a result while A waits), so that
  // no combinational path runs from jres_ready_i to the inputs. A result holds no key material
  // (the tag of an encryption or GMAC job is its output; a decryption result holds no tag), so
  // its entries are not cleared.
  // -----------------------------------------------------------------------------------------------
  jice_spill_reg #(
    .T(jice_jres_t)
  ) u_out_reg (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (join_valid),
    .in_ready_o (join_ready),
    .in_data_i  (jres_d),
    .out_valid_o(jres_valid_o),
    .out_ready_i(jres_ready_i),
    .out_data_o (jres_o)
  );

  assign idle_o = (stored_q == '0) && !jres_valid_o;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(InfoStable_A, info_valid_i && !info_ready_o |=> info_valid_i && $stable(info_i))
  // The result handshake (jres held while it waits) is checked inside u_out_reg
  // The caller's credit leaves room for every E(K,J0); a hash finds an entry without one (its
  // J0 left the AES at least the AES latency earlier)
  `JICE_ASSERT(EntryRoom_A, enc_j0_valid_i |-> (stored_q != CntWidth'(Depth)))
  `JICE_ASSERT(HashHasEntry_A, hash_valid_i |-> (stored_q > hashed_q))
  `JICE_ASSERT(HashedRange_A, hashed_q <= stored_q)
  // Formatter and inline contract on the info item
  `JICE_ASSERT(InfoLast_A, info_valid_i |-> info_i.job_last)
  logic info_kind_ok;  // kinds that carry job_last
  assign info_kind_ok = (info_i.kind == ITEM_LEN) || (info_i.kind == ITEM_TAG) ||
                        (info_i.kind == ITEM_END);
  `JICE_ASSERT(InfoKind_A, info_valid_i |-> info_kind_ok)
  `JICE_ASSERT(EndStatus_A, info_valid_i && (info_i.kind == ITEM_END) |-> (info_i.status != ST_OK))
  `JICE_ASSERT(TagKind_A, info_valid_i && (info_i.kind == ITEM_TAG) |-> info_i.dir)
  // Every job with crypto work carries a tag length of SP 800-38D: 4, 8 or 12..16 bytes
  `JICE_ASSERT(TagLenLegal_A, info_valid_i && has_crypto |-> jice_tag_len_ok(info_i.tag_len))
  // A job with crypto work joins only with its entry's tag block or its arriving hash
  `JICE_ASSERT(JoinEntry_A, pop |-> (stored_q != '0))
  // The leaving entry takes neither an E(K,J0) nor a hash in the cycle it is zeroed; E(K,J0)
  // goes into a free entry, a hash and a pop find a job's entry
  logic head_loads;  // the head entry takes an E(K,J0) or a hash
  assign head_loads = (enc_j0_valid_i && (wr_ptr_q == rd_ptr_q)) ||
                      (hash_write && (hash_ptr_q == rd_ptr_q));
  `JICE_ASSERT(ClearAlone_A, pop |-> !head_loads)
  `JICE_ASSERT(EncJ0Free_A, enc_j0_valid_i |-> !live_q[wr_ptr_q])
  `JICE_ASSERT(HashLive_A, hash_write |-> live_q[hash_ptr_q])
  `JICE_ASSERT(PopLive_A, pop |-> live_q[rd_ptr_q])

endmodule : jice_tag
