// Job formatter: turns jobs and their read data into the crypto core's items.
//
// Request side: the intake takes a job when a job tag and room in the three FIFOs are free,
// allocates the tag and pushes the job record (job FIFO, RAM storage), the read-request record
// (request FIFO) and the context number (context request FIFO). jice_fmt_rdreq issues the job's
// IV, AAD, text and tag reads; the context store answers the context requests in order.
// Data side: jice_fmt_blk assembles the read stream into blocks; RD_IV blocks go to the IV-hash
// sequencer (jice_fmt_iv_hash), the others to the data block FIFO of the item generator. The
// IV-hash sequencer takes each job with its context response, decides its status (usage policy,
// context error, key), sends its IV hash into lent GHASH slots and pushes it to the prepared-job
// buffer (jice_fmt_prep) up to PrepDepth jobs ahead of the item generator (jice_fmt_item), so
// several IV hashes are in flight. The tag table (jice_fmt_tags) frees a tag when the job result
// leaves the crypto core and gives the context store the tags that read a context (install
// interlock).
// Latency: job in to first item (96-bit IV) 3 cycles if its context response is waiting, 5 with
// the context store's read; then one item per cycle, jobs back to back.
// Handshakes: valid/ready on every stream; every valid output comes from a register.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_fmt_types.svh"
module jice_fmt
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned JobFifoDepth = Cfg.MaxJobs,  // jobs between intake and IV-hash sequencer
  parameter int unsigned ReqFifoDepth = 4,  // jobs waiting for their read requests
  parameter int unsigned RdFifoDepth = 2,  // read words: the registered input of the data side
  parameter int unsigned DataFifoDepth = 16,  // AAD, text and tag blocks ahead of the items
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_job_t = `JICE_JOB_T(Cfg),
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam type fmt_job_t = `JICE_FMT_JOB_T(Cfg),
  localparam type fmt_rdjob_t = `JICE_FMT_RDJOB_T(Cfg),
  localparam type fmt_prep_t = `JICE_FMT_PREP_T(Cfg),
  localparam type fmt_key_t = `JICE_FMT_KEY_T(Cfg),
  localparam int unsigned NumContexts = Cfg.NumContexts,
  localparam int unsigned MaxJobs = Cfg.MaxJobs,
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg),
  // Prepared jobs: as many as keep their key material within the 4,096-bit flop limit, up to 4
  localparam int unsigned PrepBits = $bits(fmt_prep_t) + $bits(fmt_key_t),
  localparam int unsigned PrepDepth = (4 * PrepBits <= 4096) ? 4 :
                                      ((3 * PrepBits <= 4096) ? 3 : 2)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,    // clock gates open for scan
  // end of a key install or zeroize: clear the idle key and H registers
  input  logic                   key_purge_i,
  // jobs and read segments from the scheduler
  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */  // the index is for the completion only
  input  jice_job_t              job_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                   rseg_valid_i,
  output logic                   rseg_ready_o,
  input  jice_seg_t              rseg_i,
  // read requests and read data (IV, AAD, text, tag)
  output logic                   rd_req_valid_o,
  input  logic                   rd_req_ready_i,
  output jice_rd_req_t           rd_req_o,
  input  logic                   rd_data_valid_i,
  output logic                   rd_data_ready_o,
  input  jice_rd_data_t          rd_data_i,
  // context store
  output logic                   ctx_req_valid_o,
  input  logic                   ctx_req_ready_i,
  output logic [CtxIdxWidth-1:0] ctx_req_o,
  input  logic                   ctx_rsp_valid_i,
  output logic                   ctx_rsp_ready_o,
  input  jice_ctx_t              ctx_rsp_i,
  /* verilator lint_off UNUSEDSIGNAL */  // allow_inline is the inline port's
  input  jice_policy_t           ctx_rsp_policy_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // job tags that read the queried context (install interlock)
  input  logic [CtxIdxWidth-1:0] ctx_busy_query_i,
  input  logic                   ctx_busy_all_i,
  output logic [MaxJobs-1:0]     ctx_busy_tags_o,
  // crypto core: items, H powers, lent IV-hash slots
  output logic                   item_valid_o,
  input  logic                   item_ready_i,
  output jice_item_t             item_o,
  output jice_aes_op_t           aes_op_o,
  output logic                   hpow_valid_o,
  input  logic                   hpow_ready_i,
  output logic [JobTagWidth-1:0] hpow_job_o,   // job tag of the set (the core's table index)
  output jice_hpow_t             hpow_o,
  output logic                   iv_hash_valid_o,
  input  logic                   iv_hash_ready_i,
  output jice_ghlend_t           iv_hash_o,
  input  logic                   iv_hash_res_valid_i,
  input  logic [127:0]           iv_hash_res_i,
  // job result left the crypto core: free its tag
  input  logic                   jres_done_i,
  input  logic [JobTagWidth-1:0] jres_job_i,
  // no job in the formatter or the crypto core
  output logic                   idle_o
);

  `JICE_STATIC_ASSERT(JobFifoCheck_A, (JobFifoDepth >= 2) && (JobFifoDepth <= MaxJobs),
                      "JobFifoDepth must be 2..Cfg.MaxJobs")
  `JICE_STATIC_ASSERT(ReqFifoCheck_A, ReqFifoDepth >= 1, "ReqFifoDepth must be at least 1")
  `JICE_STATIC_ASSERT(RdFifoCheck_A, RdFifoDepth >= 2, "RdFifoDepth must be at least 2")
  `JICE_STATIC_ASSERT(DataFifoCheck_A, (DataFifoDepth >= 2) && (DataFifoDepth <= 16),
                      "DataFifoDepth must be 2..16")
  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")

  // Context request: the context and the job tag it is read for
  typedef struct packed {
    logic [JobTagWidth-1:0] job;
    logic [CtxIdxWidth-1:0] ctx;
  } ctx_req_rec_t;

  // ---------------------------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------------------------
  logic tag_free_any;
  logic [JobTagWidth-1:0] tag_alloc;
  logic intake;
  logic job_ok;
  logic job_verify;
  logic job_reads;

  fmt_job_t job_fifo_in;
  logic job_fifo_ready;
  logic job_head_valid;
  fmt_job_t job_head;
  logic job_pop;

  fmt_rdjob_t req_fifo_in;
  logic req_fifo_ready;
  logic rdjob_valid;
  logic rdjob_ready;
  fmt_rdjob_t rdjob;

  logic ctx_fifo_ready;
  logic [$clog2(JobFifoDepth+4)-1:0] job_fifo_count;
  logic [$clog2(JobFifoDepth+4)-1:0] ctx_fifo_count;
  logic [127:0] iv_masked;

  assign job_ok     = (job_i.status == ST_OK);
  // A GMAC job always produces its tag; only a decryption reads and compares one, and a CMAC
  // verify its MAC (a CMAC job has the GMAC bit clear)
  assign job_verify = job_i.dir && !job_i.gmac;
  assign job_reads  = (job_i.iv_len > IvLenInlineMax) || (job_i.aad_segs != '0) ||
                      (job_i.text_segs != '0) || job_verify;

  // The intake waits for a free tag and room everywhere, so that no FIFO push can fail
  assign job_ready_o = tag_free_any && job_fifo_ready && req_fifo_ready && ctx_fifo_ready;
  assign intake      = job_valid_i && job_ready_o;

  // Inline IV bytes past iv_len are cleared
  always_comb begin
    for (int unsigned i = 0; i < IvInlineBytes; i++) begin
      iv_masked[8*i+:8] = (IvLenWidth'(i) < job_i.iv_len) ? job_i.iv_inline[8*i+:8] : 8'h00;
    end
  end

  always_comb begin
    job_fifo_in.job       = tag_alloc;
    job_fifo_in.qid       = job_i.qid;
    job_fifo_in.status    = job_i.status;
    job_fifo_in.detail    = job_i.detail;
    job_fifo_in.cmac      = job_i.cmac;
    job_fifo_in.verify    = job_verify;
    job_fifo_in.iv_len    = job_i.iv_len;
    job_fifo_in.iv_blk    = jice_bswap128(iv_masked);
    job_fifo_in.aad_len   = job_i.aad_len;
    job_fifo_in.text_len  = job_i.gmac ? '0 : job_i.text_len;
    job_fifo_in.aad_blks  = fmt_blocks(job_i.aad_len);
    job_fifo_in.text_blks = job_i.gmac ? '0 : fmt_blocks(job_i.text_len);
    job_fifo_in.tag_len   = job_i.tag_len;
  end

  always_comb begin
    req_fifo_in.job       = tag_alloc;
    req_fifo_in.qid       = job_i.qid;
    req_fifo_in.iv_rd     = (job_i.iv_len > IvLenInlineMax);
    req_fifo_in.iv_len    = job_i.iv_len;
    req_fifo_in.iv_ptr    = job_i.iv_ptr;
    req_fifo_in.aad_segs  = job_i.aad_segs;
    req_fifo_in.text_segs = job_i.text_segs;
    req_fifo_in.tag_rd    = job_verify;
    req_fifo_in.tag_len   = job_i.tag_len;
    req_fifo_in.tag_ptr   = job_i.tag_ptr;
  end

  // Job records (about 220 bits each): RAM storage behind a three-entry flop output stage
  jice_ram_fifo #(
    .T    (fmt_job_t),
    .Depth(JobFifoDepth)
  ) u_job_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (intake),
    .in_ready_o (job_fifo_ready),
    .in_data_i  (job_fifo_in),
    .out_valid_o(job_head_valid),
    .out_ready_i(job_pop),
    .out_data_o (job_head),
    .count_o    (job_fifo_count)
  );

  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (fmt_rdjob_t),
    .Depth    (ReqFifoDepth),
    .ClockGate(1'b0)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (intake && job_ok && job_reads),
    .in_ready_o (req_fifo_ready),
    .in_data_i  (req_fifo_in),
    .out_valid_o(rdjob_valid),
    .out_ready_i(rdjob_ready),
    .out_data_o (rdjob),
    /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Context requests of every job between intake and item generator: the context store answers
  // in order and holds its responses until the item generator takes them, so a shallower FIFO
  // would stop the intake (and with it the read requests of later jobs) behind the context path.
  // Each request carries its job tag, which the tag table marks as having read when the store
  // takes the request.
  ctx_req_rec_t ctx_fifo_in;
  ctx_req_rec_t ctx_fifo_out;

  assign ctx_fifo_in.job = tag_alloc;
  assign ctx_fifo_in.ctx = job_i.ctx;

  jice_ram_fifo #(
    .T    (ctx_req_rec_t),
    .Depth(JobFifoDepth)
  ) u_ctx_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (intake && job_ok),
    .in_ready_o (ctx_fifo_ready),
    .in_data_i  (ctx_fifo_in),
    .out_valid_o(ctx_req_valid_o),
    .out_ready_i(ctx_req_ready_i),
    .out_data_o (ctx_fifo_out),
    .count_o    (ctx_fifo_count)
  );

  assign ctx_req_o = ctx_fifo_out.ctx;

  // ---------------------------------------------------------------------------------------------
  // Job tags and the tag vector of the install interlock
  // ---------------------------------------------------------------------------------------------

  jice_fmt_tags #(
    .Cfg(Cfg)
  ) u_tags (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .free_any_o (tag_free_any),
    .alloc_tag_o(tag_alloc),
    .alloc_i    (intake),
    .alloc_ctx_i(job_i.ctx),
    .read_i     (ctx_req_valid_o && ctx_req_ready_i),
    .read_tag_i (ctx_fifo_out.job),
    .rel_i      (jres_done_i),
    .rel_tag_i  (jres_job_i),
    .query_i    (ctx_busy_query_i),
    .query_all_i(ctx_busy_all_i),
    .busy_tags_o(ctx_busy_tags_o),
    .idle_o     (idle_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------------------------
  jice_fmt_rdreq #(
    .Cfg(Cfg)
  ) u_rdreq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .test_en_i     (test_en_i),
    .job_valid_i   (rdjob_valid),
    .job_ready_o   (rdjob_ready),
    .job_i         (rdjob),
    .rseg_valid_i  (rseg_valid_i),
    .rseg_ready_o  (rseg_ready_o),
    .rseg_i        (rseg_i),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Blocks of the read stream, routed by client
  // ---------------------------------------------------------------------------------------------
  logic blk_valid;
  logic blk_ready;
  fmt_blk_t blk;
  logic blk_is_iv;
  logic iv_blk_ready;
  logic data_fifo_ready;
  logic data_blk_valid;
  logic data_blk_ready;
  fmt_blk_t data_blk;

  // The input FIFO registers the read words (its ready depends on its fill level only)
  logic          rd_word_valid;
  logic          rd_word_ready;
  jice_rd_data_t rd_word;

  jice_fifo #(
    .T    (jice_rd_data_t),
    .Depth(RdFifoDepth)
  ) u_rd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rd_data_valid_i),
    .in_ready_o (rd_data_ready_o),
    .in_data_i  (rd_data_i),
    .out_valid_o(rd_word_valid),
    .out_ready_i(rd_word_ready),
    .out_data_o (rd_word),
    /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  jice_fmt_blk #(
    .Cfg(Cfg)
  ) u_blk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .rd_data_valid_i(rd_word_valid),
    .rd_data_ready_o(rd_word_ready),
    .rd_data_i      (rd_word),
    .blk_valid_o    (blk_valid),
    .blk_ready_i    (blk_ready),
    .blk_o          (blk)
  );

  assign blk_is_iv = (blk.client == RD_IV);
  assign blk_ready = blk_is_iv ? iv_blk_ready : data_fifo_ready;

  // AAD, text and tag blocks wait here for their items, so that the IV blocks of the following
  // jobs, which the read stream carries behind them, reach the IV-hash sequencer ahead of time.
  // The read stream is shared in order with the scheduler's descriptors, so the FIFO also keeps
  // the cycles the item generator spends on J0 and LEN items from stopping the descriptors.
  jice_fifo #(
    .T    (fmt_blk_t),
    .Depth(DataFifoDepth)
  ) u_data_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (blk_valid && !blk_is_iv),
    .in_ready_o (data_fifo_ready),
    .in_data_i  (blk),
    .out_valid_o(data_blk_valid),
    .out_ready_i(data_blk_ready),
    .out_data_o (data_blk),
    /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------------------------
  // Usage policy of the head job's context (programming model, status ST_POLICY): look-aside
  // use, the queue's bit, the direction (a GMAC job and a CMAC generate encrypt, a decryption
  // and a CMAC verify verify), the mode (CMAC: allow_cmac; GCM and GMAC: deny_gcm clear), and
  // for a GCM job on a gmac_only context no text
  // ---------------------------------------------------------------------------------------------
  logic ctx_policy_ok;
  logic policy_dir_ok;
  logic policy_mode_ok;

  assign policy_dir_ok  = job_head.verify ? ctx_rsp_policy_i.allow_decrypt :
                          ctx_rsp_policy_i.allow_encrypt;
  assign policy_mode_ok = job_head.cmac ? ctx_rsp_policy_i.allow_cmac :
                          (!ctx_rsp_policy_i.deny_gcm &&
                           !(ctx_rsp_policy_i.gmac_only && (job_head.text_len != '0)));
  assign ctx_policy_ok  = ctx_rsp_policy_i.allow_lookaside &&
                          ctx_rsp_policy_i.queues[3'(job_head.qid)] && policy_dir_ok &&
                          policy_mode_ok;

  // ---------------------------------------------------------------------------------------------
  // Status, key material and J0 of each job, ahead of the item generator
  // ---------------------------------------------------------------------------------------------
  logic      prep_room;
  logic      prep_push;
  fmt_prep_t prep_in;
  fmt_key_t  prep_key_in;
  logic      prep_valid;
  fmt_prep_t prep_head;
  fmt_key_t  prep_head_key;
  logic      prep_pop;
  logic      j0_valid;
  logic [127:0] j0;

  jice_fmt_iv_hash #(
    .Cfg(Cfg)
  ) u_iv_hash (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_en_i      (test_en_i),
    .key_purge_i    (key_purge_i),
    .head_valid_i   (job_head_valid),
    .head_i         (job_head),
    .pop_o          (job_pop),
    .ctx_valid_i    (ctx_rsp_valid_i),
    .ctx_ready_o    (ctx_rsp_ready_o),
    .ctx_i          (ctx_rsp_i),
    .ctx_policy_ok_i(ctx_policy_ok),
    .blk_valid_i    (blk_valid && blk_is_iv),
    .blk_ready_o    (iv_blk_ready),
    .blk_i          (blk),
    .iv_hash_valid_o    (iv_hash_valid_o),
    .iv_hash_ready_i    (iv_hash_ready_i),
    .iv_hash_o          (iv_hash_o),
    .prep_room_i    (prep_room),
    .prep_push_o    (prep_push),
    .prep_o         (prep_in),
    .prep_key_o     (prep_key_in)
  );

  jice_fmt_prep #(
    .Cfg  (Cfg),
    .Depth(PrepDepth)
  ) u_prep (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .push_i      (prep_push),
    .room_o      (prep_room),
    .push_rec_i  (prep_in),
    .push_key_i  (prep_key_in),
    .j0_push_i   (iv_hash_res_valid_i),
    .j0_i        (iv_hash_res_i),
    .head_valid_o(prep_valid),
    .head_o      (prep_head),
    .head_key_o  (prep_head_key),
    .j0_valid_o  (j0_valid),
    .j0_o        (j0),
    .pop_i       (prep_pop)
  );

  // ---------------------------------------------------------------------------------------------
  // Items
  // ---------------------------------------------------------------------------------------------
  jice_fmt_item #(
    .Cfg(Cfg)
  ) u_item (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .key_purge_i (key_purge_i),
    .head_valid_i(prep_valid),
    .head_i      (prep_head),
    .head_key_i  (prep_head_key),
    .j0_valid_i  (j0_valid),
    .j0_i        (j0),
    .pop_o       (prep_pop),
    .blk_valid_i (data_blk_valid),
    .blk_ready_o (data_blk_ready),
    .blk_i       (data_blk),
    .item_valid_o(item_valid_o),
    .item_ready_i(item_ready_i),
    .item_o      (item_o),
    .aes_op_o    (aes_op_o),
    .hpow_valid_o(hpow_valid_o),
    .hpow_ready_i(hpow_ready_i),
    .hpow_job_o  (hpow_job_o),
    .hpow_o      (hpow_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Interface checks
  // ---------------------------------------------------------------------------------------------
  logic job_wait;
  logic ctx_rsp_wait;
  logic ctx_req_wait;
  logic job_chk;
  logic job_err;
  logic job_iv_ok;
  logic job_aad_ok;
  logic job_text_ok;
  logic job_err_ok;
  logic job_tag_ok;
  logic job_cmac_ok;

  assign job_wait     = job_valid_i && !job_ready_o;
  assign ctx_rsp_wait = ctx_rsp_valid_i && !ctx_rsp_ready_o;
  assign ctx_req_wait = ctx_req_valid_o && !ctx_req_ready_i;
  assign job_chk      = job_valid_i && (job_i.status == ST_OK);
  assign job_err      = job_valid_i && (job_i.status != ST_OK);
  // A CMAC job has no IV and a MAC length of 1..16 bytes
  assign job_iv_ok    = job_i.cmac ? (job_i.iv_len == '0) :
                        ((job_i.iv_len >= IvLenWidth'(IvMinBytes)) &&
                         (job_i.iv_len <= IvLenWidth'(IvMaxBytes)));
  assign job_tag_ok   = job_i.cmac ? jice_mac_len_ok(job_i.tag_len) :
                        jice_tag_len_ok(job_i.tag_len);
  assign job_aad_ok   = ((job_i.aad_len == '0) == (job_i.aad_segs == '0));
  assign job_text_ok  = (((job_i.text_len == '0) || job_i.gmac) == (job_i.text_segs == '0));
  assign job_err_ok   = (job_i.aad_segs == '0) && (job_i.text_segs == '0);
  assign job_cmac_ok  = !job_i.cmac || ((job_i.aad_len == '0) && !job_i.gmac);

  `JICE_ASSERT(JobStable_A, job_wait |=> job_valid_i && $stable(job_i))
  `JICE_ASSERT(CtxRspStable_A, ctx_rsp_wait |=> ctx_rsp_valid_i && $stable(ctx_rsp_i))
  `JICE_ASSERT(CtxReqStable_A, ctx_req_wait |=> ctx_req_valid_o && $stable(ctx_req_o))
  // A job's context request leaves before the job leaves the job FIFO (its response is taken
  // when the job's first item is made)
  `JICE_ASSERT(CtxReqWithinJobs_A, 32'(ctx_fifo_count) <= 32'(job_fifo_count))
  `JICE_ASSERT(JobIvLen_A, job_chk |-> job_iv_ok)
  `JICE_ASSERT(JobAadSegs_A, job_chk |-> job_aad_ok)
  `JICE_ASSERT(JobTextSegs_A, job_chk |-> job_text_ok)
  `JICE_ASSERT(JobNoSegsOnError_A, job_err |-> job_err_ok)
  `JICE_ASSERT(JobTagLen_A, job_chk |-> job_tag_ok)
  `JICE_ASSERT(JobCmacFields_A, job_chk |-> job_cmac_ok)
  `JICE_ASSERT(JobCtxRange_A, job_chk |-> (32'(job_i.ctx) < NumContexts))

endmodule : jice_fmt
