// Read-request sequencer of the formatter (request side).
//
// Per job record (fmt_rdjob_t) it issues, one request per cycle and in this order: the IV
// (client RD_IV, one segment, only for IVs longer than the inline field), the AAD segments
// (RD_AAD, last on the final one), the text segments (RD_TEXT, last on the final one) and for a
// decryption the expected tag (RD_TAG, tag_len bytes). The AAD and text segments come from the
// scheduler's read-segment stream. The user field is the job tag.
// The next job record is taken in the cycle the current job's last request is issued, so
// requests of consecutive jobs follow without a gap.
// The job and request registers have their own clock gates.
// Latency: a request leaves from the output register one cycle after it is chosen.
// Handshakes: valid/ready everywhere; rd_req_valid_o comes from a register.
`include "jice_assert.svh"
`include "jice_fmt_types.svh"
module jice_fmt_rdreq
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type fmt_rdjob_t = `JICE_FMT_RDJOB_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,  // clock gates open for scan
  // job records
  input  logic         job_valid_i,
  output logic         job_ready_o,
  input  fmt_rdjob_t   job_i,
  // read segments of the AAD and the text, in job order
  input  logic         rseg_valid_i,
  output logic         rseg_ready_o,
  input  jice_seg_t    rseg_i,
  // read requests
  output logic         rd_req_valid_o,
  input  logic         rd_req_ready_i,
  output jice_rd_req_t rd_req_o
);

  // Current job: addresses and what is left to request
  logic [JobTagWidth-1:0] job_q;
  logic [jice_queue_width(Cfg)-1:0] qid_q;
  logic [IvLenWidth-1:0] iv_len_q;
  logic [AddrWidth-1:0] iv_ptr_q;
  logic [TagLenWidth-1:0] tag_len_q;
  logic [AddrWidth-1:0] tag_ptr_q;
  logic iv_left_d;
  logic iv_left_q;
  logic tag_left_d;
  logic tag_left_q;
  logic [SegCountWidth-1:0] aad_left_d;
  logic [SegCountWidth-1:0] aad_left_q;
  logic [SegCountWidth-1:0] text_left_d;
  logic [SegCountWidth-1:0] text_left_q;
  // What is left of the current job after this cycle's request
  logic iv_left_after;
  logic tag_left_after;
  logic [SegCountWidth-1:0] aad_left_after;
  logic [SegCountWidth-1:0] text_left_after;
  logic work_after;

  // Output register
  jice_rd_req_t req_d;
  jice_rd_req_t req_q;
  logic req_valid_d;
  logic req_valid_q;

  logic out_free;
  logic sel_iv;
  logic sel_aad;
  logic sel_text;
  logic sel_tag;
  logic sel_seg;
  logic issue;
  logic load;

  assign out_free = !req_valid_q || rd_req_ready_i;

  // What the current job asks for next (fixed order IV, AAD, text, tag)
  always_comb begin
    sel_iv   = iv_left_q;
    sel_aad  = !iv_left_q && (aad_left_q != '0);
    sel_text = !iv_left_q && (aad_left_q == '0) && (text_left_q != '0);
    sel_tag  = !iv_left_q && (aad_left_q == '0) && (text_left_q == '0) && tag_left_q;
    sel_seg  = sel_aad || sel_text;
  end

  assign issue        = out_free && (sel_iv || sel_tag || (sel_seg && rseg_valid_i));
  assign rseg_ready_o = out_free && sel_seg;

  // Remaining work after this cycle's request
  always_comb begin
    iv_left_after   = iv_left_q && !(issue && sel_iv);
    tag_left_after  = tag_left_q && !(issue && sel_tag);
    aad_left_after  = aad_left_q - SegCountWidth'((issue && sel_aad) ? 1 : 0);
    text_left_after = text_left_q - SegCountWidth'((issue && sel_text) ? 1 : 0);
    work_after      = iv_left_after || tag_left_after || (aad_left_after != '0) ||
                      (text_left_after != '0);
  end

  // Take the next job when the current one has nothing left after this cycle
  assign job_ready_o = !work_after;
  assign load        = job_valid_i && job_ready_o;

  always_comb begin
    iv_left_d   = iv_left_after;
    tag_left_d  = tag_left_after;
    aad_left_d  = aad_left_after;
    text_left_d = text_left_after;
    if (load) begin
      iv_left_d   = job_i.iv_rd;
      tag_left_d  = job_i.tag_rd;
      aad_left_d  = job_i.aad_segs;
      text_left_d = job_i.text_segs;
    end
  end

  // The request chosen this cycle (loaded with issue)
  always_comb begin
    req_d.user = UserWidth'(job_q);
    req_d.qid  = 3'(qid_q);
    if (sel_iv) begin
      req_d.addr   = iv_ptr_q;
      req_d.len    = LenWidth'(iv_len_q);
      req_d.client = RD_IV;
      req_d.last   = 1'b1;
    end else if (sel_seg) begin
      req_d.addr   = rseg_i.addr;
      req_d.len    = rseg_i.len;
      req_d.client = sel_aad ? RD_AAD : RD_TEXT;
      req_d.last   = sel_aad ? (aad_left_q == 4'd1) : (text_left_q == 4'd1);
    end else begin
      req_d.addr   = tag_ptr_q;
      req_d.len    = LenWidth'(tag_len_q);
      req_d.client = RD_TAG;
      req_d.last   = 1'b1;
    end
  end

  always_comb begin
    req_valid_d = req_valid_q;
    if (issue) begin
      req_valid_d = 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iv_left_q   <= 1'b0;
      tag_left_q  <= 1'b0;
      aad_left_q  <= '0;
      text_left_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
      iv_left_q   <= iv_left_d;
      tag_left_q  <= tag_left_d;
      aad_left_q  <= aad_left_d;
      text_left_q <= text_left_d;
    end
  end

  // Job registers (tag, IV and tag pointers and lengths) and the request register, each bank on
  // its own clock gate
  logic job_clk;
  logic req_clk;

  jice_clk_gate u_job_cg (
    .clk_i    (clk_i),
    .en_i     (load),
    .test_en_i(test_en_i),
    .clk_o    (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q     <= job_i.job;
    qid_q     <= job_i.qid;
    iv_len_q  <= job_i.iv_len;
    iv_ptr_q  <= job_i.iv_ptr;
    tag_len_q <= job_i.tag_len;
    tag_ptr_q <= job_i.tag_ptr;
  end

  jice_clk_gate u_req_cg (
    .clk_i    (clk_i),
    .en_i     (issue),
    .test_en_i(test_en_i),
    .clk_o    (req_clk)
  );

  always_ff @(posedge req_clk) begin
    req_q <= req_d;
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  logic job_work;
  logic req_wait;
  logic job_wait;
  logic seg_wait;

  assign job_work = job_i.iv_rd || job_i.tag_rd || (job_i.aad_segs != '0) ||
                    (job_i.text_segs != '0);
  assign req_wait = rd_req_valid_o && !rd_req_ready_i;
  assign job_wait = job_valid_i && !job_ready_o;
  assign seg_wait = rseg_valid_i && !rseg_ready_o;

  // Every job record asks for at least one request
  `JICE_ASSERT(JobHasWork_A, load |-> job_work)
  `JICE_ASSERT(ReqStable_A, req_wait |=> rd_req_valid_o && $stable(rd_req_o))
  `JICE_ASSERT(JobStable_A, job_wait |=> job_valid_i && $stable(job_i))
  `JICE_ASSERT(SegStable_A, seg_wait |=> rseg_valid_i && $stable(rseg_i))
  `JICE_ASSERT(SegLen_A, rseg_valid_i && rseg_ready_o |-> rseg_i.len != '0)

endmodule : jice_fmt_rdreq
