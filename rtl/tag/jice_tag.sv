// Tag unit of one item stream: the E(K,J0) buffer, the hash and MAC joins and the job result.
//
// Per job, in job order: an entry (E(K,J0) as J0 leaves the AES, or 0 for a CMAC job as its
// first-block marker leaves; room by the caller's credit) with the job tag, the data hash (a pulse
// from GHASH, XORed into the oldest GCM entry without one) or the CMAC MAC (a pulse with its job
// tag, written into the CMAC entry of that tag), and the job's last item (info: ITEM_LEN,
// ITEM_CMAC or ITEM_TAG, or ITEM_END for a job without crypto work). A job joins when its info is
// offered and, unless ITEM_END, the head entry holds its tag block or its hash arrives in this
// cycle (straight from GHASH into the compare). The head entry's job tag must equal the info's
// (and a LEN or CMAC info the entry's kind): otherwise the job ends with ST_JOB_ERR and a zero
// tag. Tag = tag block cut to tag_len bytes, in bus order with the bytes past tag_len zero, for
// generate jobs with ST_OK. A verify compares over tag_len bytes: the XOR of all 16 bytes masked
// and OR-reduced in one fixed cycle; a mismatch or an illegal length (GCM: SP 800-38D's; CMAC: 1
// to 16) gives ST_AUTH_FAIL unless an error status of the job wins.
// Latency: jres_valid_o one cycle after the join (two-entry output register); one job per cycle.
// Handshakes: valid/ready on info and jres; enc_j0, hash and MAC have no ready; entry_free_o
// pulses when an entry leaves (the caller's credit). Each entry bank has its own clock gate; an
// entry is zeroed as its job leaves, and key_purge_i zeroes every entry that holds no job.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_tag
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned Depth = 4,  // entries: jobs between their J0 and their result
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_jres_t = `JICE_JRES_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,     // forces the clock gates open
  input  logic         key_purge_i,   // end of a zeroize or install: zero the free entries
  // entry of the next job with crypto work: E(K,J0) (block order; 0 for CMAC), job tag, kind
  input  logic         enc_j0_valid_i,
  input  logic [127:0] enc_j0_i,
  input  logic [JobTagWidth-1:0] enc_j0_job_i,
  input  logic         enc_j0_cmac_i,
  // data hash of the oldest GCM job without one, block order
  input  logic         hash_valid_i,
  input  logic [127:0] hash_i,
  // CMAC MAC of a job, block order
  input  logic         mac_valid_i,
  input  logic [JobTagWidth-1:0] mac_job_i,
  input  logic [127:0] mac_i,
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
  // Entries: E(K,J0) (0 for CMAC), then the tag block once the hash or the MAC is in
  // -----------------------------------------------------------------------------------------------
  typedef logic [PtrWidth-1:0] ptr_t;

  logic [127:0]        blk_q[Depth];
  ptr_t                wr_ptr_d;
  ptr_t                wr_ptr_q;
  ptr_t                rd_ptr_d;
  ptr_t                rd_ptr_q;
  logic [CntWidth-1:0] stored_d;
  logic [CntWidth-1:0] stored_q;
  logic                has_crypto;
  logic                bypass;      // the arriving hash belongs to the head entry
  logic                blk_ready;
  logic                join_valid;
  logic                join_ready;
  logic                go;
  logic                pop;
  logic                hash_write;  // the arriving hash is XORed into its entry
  ptr_t                hash_ptr;    // oldest GCM entry without its hash
  logic [Depth-1:0]    mac_hit;     // the CMAC entry of the arriving MAC's job tag
  logic                mac_write;

  // Per entry: a job holds it (live), it is a CMAC job's, its hash or MAC is in (done), job tag
  logic [Depth-1:0]       live_d;
  logic [Depth-1:0]       live_q;
  logic [Depth-1:0]       cmac_d;
  logic [Depth-1:0]       cmac_q;
  logic [Depth-1:0]       done_d;
  logic [Depth-1:0]       done_q;
  logic [JobTagWidth-1:0] job_d[Depth];
  logic [JobTagWidth-1:0] job_q[Depth];

  // GCM entries in job order, for the hashes that come in that order: a ring of entry numbers
  ptr_t                gcm_idx_q[Depth];
  ptr_t                gcm_wr_d;
  ptr_t                gcm_wr_q;
  ptr_t                gcm_rd_d;
  ptr_t                gcm_rd_q;
  logic                gcm_push;

  // A job without an entry ends with ITEM_END
  assign has_crypto   = (info_i.kind != ITEM_END);
  assign hash_ptr     = gcm_idx_q[gcm_rd_q];
  assign bypass       = hash_valid_i && (hash_ptr == rd_ptr_q);
  assign blk_ready    = done_q[rd_ptr_q] || bypass;
  assign join_valid   = info_valid_i && (!has_crypto || blk_ready);
  assign go           = join_valid && join_ready;
  assign info_ready_o = go;
  assign pop          = go && has_crypto;
  assign hash_write   = hash_valid_i && !(bypass && pop);
  assign entry_free_o = pop;
  assign gcm_push     = enc_j0_valid_i && !enc_j0_cmac_i;

  for (genvar i = 0; i < Depth; i++) begin : g_mac_hit
    assign mac_hit[i] = mac_valid_i && live_q[i] && cmac_q[i] && !done_q[i] &&
                        (job_q[i] == mac_job_i);
  end
  assign mac_write = |mac_hit;

  always_comb begin : p_pointers
    wr_ptr_d = enc_j0_valid_i ? ptr_after(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = pop ? ptr_after(rd_ptr_q) : rd_ptr_q;
    gcm_wr_d = gcm_push ? ptr_after(gcm_wr_q) : gcm_wr_q;
    gcm_rd_d = hash_valid_i ? ptr_after(gcm_rd_q) : gcm_rd_q;
    stored_d = stored_q;
    if (enc_j0_valid_i && !pop) begin
      stored_d = stored_q + 1'b1;
    end else if (pop && !enc_j0_valid_i) begin
      stored_d = stored_q - 1'b1;
    end
  end

  always_comb begin : p_entry_state
    live_d = live_q;
    cmac_d = cmac_q;
    done_d = done_q;
    job_d  = job_q;
    if (pop) begin
      live_d[rd_ptr_q] = 1'b0;
      done_d[rd_ptr_q] = 1'b0;
    end
    if (hash_write) begin
      done_d[hash_ptr] = 1'b1;
    end
    done_d = done_d | mac_hit;
    if (enc_j0_valid_i) begin
      live_d[wr_ptr_q] = 1'b1;
      cmac_d[wr_ptr_q] = enc_j0_cmac_i;
      done_d[wr_ptr_q] = 1'b0;
      job_d[wr_ptr_q]  = enc_j0_job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      gcm_wr_q <= '0;
      gcm_rd_q <= '0;
      stored_q <= '0;
      live_q   <= '0;
      cmac_q   <= '0;
      done_q   <= '0;
      job_q    <= '{default: '0};
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      gcm_wr_q <= gcm_wr_d;
      gcm_rd_q <= gcm_rd_d;
      stored_q <= stored_d;
      live_q   <= live_d;
      cmac_q   <= cmac_d;
      done_q   <= done_d;
      job_q    <= job_d;
    end
  end

  // Entry numbers of the GCM ring: written once per GCM entry, no reset (read only while a GCM
  // entry without its hash exists)
  for (genvar i = 0; i < Depth; i++) begin : g_gcm_idx
    jice_gated_reg #(
      .T        (ptr_t),
      .ClockGate(1'b0)
    ) u_idx (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .en_i     (gcm_push && (gcm_wr_q == ptr_t'(i))),
      .d_i      (wr_ptr_q),
      .q_o      (gcm_idx_q[i])
    );
  end

  // An entry loads E(K,J0) or, later, its own value XOR the hash or the MAC, and is zeroed as its
  // job leaves, so that no E(K,J0), tag block or MAC of a finished job stays behind. These never
  // meet in one cycle: the leaving entry is the head, which takes no E(K,J0) (the caller's credit
  // returns only after the pop), no hash (a hash for the head in the cycle of its pop goes straight
  // into the compare) and no MAC (a CMAC head joins only once its MAC is in). A key purge zeroes
  // every entry that holds no job (after a reset under traffic the entries of the lost jobs still
  // hold their E(K,J0)).
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    logic         load_enc_j0;
    logic         load_hash;
    logic         clear;
    logic         entry_clk;
    logic [127:0] entry_d;
    logic [127:0] entry_q;
    assign load_enc_j0 = enc_j0_valid_i && (wr_ptr_q == PtrWidth'(i));
    assign load_hash = (hash_write && (hash_ptr == PtrWidth'(i))) || mac_hit[i];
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
        entry_d = entry_q ^ (mac_hit[i] ? mac_i : hash_i);
      end
    end
    always_ff @(posedge entry_clk) begin
      entry_q <= entry_d;
    end
    assign blk_q[i] = entry_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Join: job check, truncation and constant-time compare
  // -----------------------------------------------------------------------------------------------
  logic [127:0] tag_blk;
  logic [127:0] tag_mask;
  logic         mismatch;
  logic         job_ok;
  logic         len_ok;
  jice_jres_t   jres_d;

  assign tag_blk = blk_q[rd_ptr_q] ^ (bypass ? hash_i : '0);

  // The head entry is the info's job: same job tag, and a LEN info joins a GCM entry, a CMAC info
  // a CMAC entry (a TAG info either)
  assign job_ok = (job_q[rd_ptr_q] == info_i.job) &&
                  !((info_i.kind == ITEM_LEN) && cmac_q[rd_ptr_q]) &&
                  !((info_i.kind == ITEM_CMAC) && !cmac_q[rd_ptr_q]);

  // MAC lengths: SP 800-38D's for GCM, 1 to 16 bytes for CMAC
  assign len_ok = cmac_q[rd_ptr_q] ? ((info_i.tag_len != '0) && (info_i.tag_len <= 5'd16)) :
                                     jice_tag_len_ok(info_i.tag_len);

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
    if (has_crypto && !job_ok) begin
      // Another job's entry: its tag block must not leave, whatever the info's status
      jres_d.status = ST_JOB_ERR;
    end else if (info_i.status == ST_OK) begin
      // A tag length outside the mode's fails closed: a mask of 0 bytes would pass any tag
      if (has_crypto && info_i.dir && (mismatch || !len_ok)) begin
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
  // The caller's credit leaves room for every E(K,J0); a hash finds a GCM entry without one (its
  // J0 left the AES at least the AES latency earlier); a MAC finds exactly one CMAC entry of its
  // job tag without a MAC (its marker left the AES before the message's first block)
  `JICE_ASSERT(EntryRoom_A, enc_j0_valid_i |-> (stored_q != CntWidth'(Depth)))
  logic hash_entry_ok;  // a GCM entry without its hash waits
  assign hash_entry_ok = (gcm_rd_q != gcm_wr_q) && live_q[hash_ptr] && !cmac_q[hash_ptr] &&
                         !done_q[hash_ptr];
  `JICE_ASSERT(HashHasEntry_A, hash_valid_i |-> hash_entry_ok)
  `JICE_ASSERT_ONEHOT0(MacOneHit_A, mac_hit)
  `JICE_ASSERT(MacHit_A, mac_valid_i |-> mac_write)
  // Formatter and inline contract on the info item
  `JICE_ASSERT(InfoLast_A, info_valid_i |-> info_i.job_last)
  logic info_kind_ok;  // kinds that carry job_last
  assign info_kind_ok = (info_i.kind == ITEM_LEN) || (info_i.kind == ITEM_TAG) ||
                        (info_i.kind == ITEM_END) || (info_i.kind == ITEM_CMAC);
  `JICE_ASSERT(InfoKind_A, info_valid_i |-> info_kind_ok)
  `JICE_ASSERT(EndStatus_A, info_valid_i && (info_i.kind == ITEM_END) |-> (info_i.status != ST_OK))
  `JICE_ASSERT(TagKind_A, info_valid_i && (info_i.kind == ITEM_TAG) |-> info_i.dir)
  // Every job with crypto work carries a legal tag length of its mode
  `JICE_ASSERT(TagLenLegal_A, info_valid_i && has_crypto && (stored_q != '0) |-> len_ok)
  // A job joins its own entry (the RTL ends a mismatch with ST_JOB_ERR; the sender contract
  // says it never happens)
  `JICE_ASSERT(JoinJob_A, pop |-> job_ok)
  // A job with crypto work joins only with its entry's tag block or its arriving hash
  `JICE_ASSERT(JoinEntry_A, pop |-> (stored_q != '0))
  // The leaving entry takes neither an E(K,J0), a hash nor a MAC in the cycle it is zeroed;
  // E(K,J0) goes into a free entry, a hash and a pop find a job's entry
  logic head_loads;  // the head entry takes an E(K,J0), a hash or a MAC
  assign head_loads = (enc_j0_valid_i && (wr_ptr_q == rd_ptr_q)) ||
                      (hash_write && (hash_ptr == rd_ptr_q)) || mac_hit[rd_ptr_q];
  `JICE_ASSERT(ClearAlone_A, pop |-> !head_loads)
  `JICE_ASSERT(EncJ0Free_A, enc_j0_valid_i |-> !live_q[wr_ptr_q])
  `JICE_ASSERT(HashLive_A, hash_write |-> live_q[hash_ptr])
  `JICE_ASSERT(PopLive_A, pop |-> live_q[rd_ptr_q])

endmodule : jice_tag
