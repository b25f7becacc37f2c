// Result stage of the inline port: pairs each frame result of the crypto core with the frame's
// tail record, sends the replay read-modify-write of a validated frame to the context store,
// and offers the head frame's complete result (ICV, or ICV and replay status) to the egress.
// FIFOs: tail records and replay answers MaxFrames entries, results four.
//
// Results come in frame order, one per frame with crypto work; the tail record of a frame is
// pushed at its last ingress beat, before its LEN item, so it is always there first. Every
// validated frame with crypto work sends {ctx, pn, ok} (the store pairs frame ends with frame
// starts), ok = ICV matched and no end error; its answer joins the result. A frame with an end
// error (MALFORMED, RX_ERR) has no ICV and no replay check: ok = 0 (no update), no ICV_FAIL, its
// answer unused.
// The result and replay FIFOs are
// bypassed when empty: out_valid_o rises in the cycle the core's result (protect) or the store's
// answer (validate) arrives, and an entry taken in that cycle is not stored.
// Latency: result in -> out 0 cycles (protect); result in -> replay request 1 cycle; replay
// answer -> out 0 cycles.
// Handshakes: valid/ready on the result, the replay request and its answer; out_pop_i only
// while out_valid_o; pushes of tail records have room by frame credit.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_inl_result
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_inl_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned MaxFrames = 16,  // frames in the port: tail and answer FIFO depth
  // the context store's answer to a frame end, at most this many cycles after the request
  // (the premise of the validate hold, asserted)
  parameter int unsigned EndRspLatency = InlEndRspLatency,
  localparam type jice_jres_t = `JICE_JRES_T(Cfg)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              test_en_i,  // opens the clock gates for scan
  // tail records of frames with crypto work
  input  logic              tail_push_i,
  input  jice_inl_tail_t    tail_i,
  // frame results of the crypto core
  input  logic              res_valid_i,
  output logic              res_ready_o,
  input  jice_jres_t        res_i,
  // frame end of validated frames: replay read-modify-write in the context store
  output logic              end_req_valid_o,
  input  logic              end_req_ready_i,
  output jice_inl_end_req_t end_req_o,
  input  logic              end_rsp_valid_i,
  output logic              end_rsp_ready_o,
  input  jice_inl_end_rsp_t end_rsp_i,
  // complete result of the oldest frame to the egress
  output logic              out_valid_o,
  output jice_inl_res_t     out_o,
  input  logic              out_pop_i,
  // nothing in flight
  output logic              idle_o
);

  localparam int unsigned CntWidth = $clog2(MaxFrames + 1);
  // Results wait here from the core's result until the frame's last beat leaves. The oldest is
  // always the one the egress needs next, so a full FIFO only holds the next results in the
  // core (ready low) and never blocks the egress: four entries of 130 bits
  localparam int unsigned ResDepth = 4;
  localparam int unsigned ResCntWidth = $clog2(ResDepth + 1);

  // Result FIFO entry
  typedef struct packed {
    logic [127:0] icv;
    logic         icv_fail;
    logic         validate;  // joins the next replay answer
    logic         checked;  // no end error: the answer gives REPLAY_FAIL
  } res_entry_t;

  // -----------------------------------------------------------------------------------------------
  // Tail records
  // -----------------------------------------------------------------------------------------------
  logic                tail_in_ready;
  logic                tail_valid;
  logic                tail_pop;
  jice_inl_tail_t      tail;
  logic [CntWidth-1:0] tail_count;

  // Entries of 42 bits: one clock gate per entry
  jice_fifo #(
    .T    (jice_inl_tail_t),
    .Depth(MaxFrames)
  ) u_tail_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (tail_push_i),
    .in_ready_o (tail_in_ready),
    .in_data_i  (tail_i),
    .out_valid_o(tail_valid),
    .out_ready_i(tail_pop),
    .out_data_o (tail),
    .count_o    (tail_count)
  );

  // -----------------------------------------------------------------------------------------------
  // Pairing: a result is taken with its tail record, when the result FIFO has room and, for a
  // validated frame, the replay request register is free
  // -----------------------------------------------------------------------------------------------
  logic              res_fifo_ready;
  logic              res_take;
  logic              is_validate;
  logic              checked;  // a validated frame without an end error: ICV and replay checks
  res_entry_t        res_new;
  logic              req_valid_q;
  logic              req_valid_d;
  jice_inl_end_req_t req_q;

  assign is_validate = (tail.dir == InlDirValidate);
  assign checked     = is_validate && !tail.end_err;
  assign res_ready_o = tail_valid && res_fifo_ready && (!is_validate || !req_valid_q);
  assign res_take    = res_valid_i && res_ready_o;
  assign tail_pop    = res_take;

  always_comb begin : p_res_new
    res_new.icv      = is_validate ? '0 : res_i.tag;
    res_new.icv_fail = checked && (res_i.status != ST_OK);
    res_new.validate = is_validate;
    res_new.checked  = checked;
  end

  always_comb begin : p_req
    req_valid_d = req_valid_q;
    if (res_take && is_validate) begin
      req_valid_d = 1'b1;
    end else if (end_req_ready_i) begin
      req_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
    end
  end

  // The frame end request (41 bits), clocked only when a validated frame's result is taken
  jice_inl_end_req_t req_d;
  logic              req_en;
  logic              req_clk;

  always_comb begin : p_req_data
    req_d.ctx = tail.ctx;
    req_d.pn  = tail.pn;
    req_d.ok  = checked && (res_i.status == ST_OK);
  end

  assign req_en = res_take && is_validate;

  jice_clk_gate u_req_cg (
    .clk_i    (clk_i),
    .en_i     (req_en),
    .test_en_i(test_en_i),
    .clk_o    (req_clk)
  );

  always_ff @(posedge req_clk) begin
    req_q <= req_d;
  end

  assign end_req_valid_o = req_valid_q;
  assign end_req_o       = req_q;

  // -----------------------------------------------------------------------------------------------
  // Result and replay FIFOs, bypassed when empty
  // -----------------------------------------------------------------------------------------------
  logic                res_fifo_valid;
  logic                res_fifo_push;
  logic                res_fifo_pop;
  res_entry_t          res_fifo_out;
  logic [ResCntWidth-1:0] res_count;
  logic                rpl_fifo_ready;
  logic                rpl_fifo_valid;
  logic                rpl_fifo_push;
  logic                rpl_fifo_pop;
  logic                rpl_fifo_out;
  logic [CntWidth-1:0] rpl_count;
  logic                rpl_take;
  logic                head_valid;
  res_entry_t          head;
  logic                rpl_valid;
  logic                rpl_ok;

  assign end_rsp_ready_o = rpl_fifo_ready;
  assign rpl_take        = end_rsp_valid_i && end_rsp_ready_o;

  assign head_valid  = res_fifo_valid || res_take;
  assign head        = res_fifo_valid ? res_fifo_out : res_new;
  assign rpl_valid   = rpl_fifo_valid || rpl_take;
  assign rpl_ok      = rpl_fifo_valid ? rpl_fifo_out : end_rsp_i.replay_ok;
  assign out_valid_o = head_valid && (!head.validate || rpl_valid);

  always_comb begin : p_out
    out_o.icv         = head.icv;
    out_o.icv_fail    = head.icv_fail;
    out_o.replay_fail = head.checked && !rpl_ok;
  end

  // An entry popped in the cycle it arrives at an empty FIFO is not stored
  assign res_fifo_pop  = out_pop_i && res_fifo_valid;
  assign res_fifo_push = res_take && !(out_pop_i && !res_fifo_valid);
  assign rpl_fifo_pop  = out_pop_i && head.validate && rpl_fifo_valid;
  assign rpl_fifo_push = rpl_take && !(out_pop_i && head.validate && !rpl_fifo_valid);

  // Entries of 131 bits: one clock gate per entry
  jice_fifo #(
    .T    (res_entry_t),
    .Depth(ResDepth)
  ) u_res_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (res_fifo_push),
    .in_ready_o (res_fifo_ready),
    .in_data_i  (res_new),
    .out_valid_o(res_fifo_valid),
    .out_ready_i(res_fifo_pop),
    .out_data_o (res_fifo_out),
    .count_o    (res_count)
  );

  // Entries of 1 bit: an enable multiplexer costs less than a clock gate
  jice_fifo #(
    .T        (logic),
    .Depth    (MaxFrames),
    .ClockGate(1'b0)
  ) u_rpl_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rpl_fifo_push),
    .in_ready_o (rpl_fifo_ready),
    .in_data_i  (end_rsp_i.replay_ok),
    .out_valid_o(rpl_fifo_valid),
    .out_ready_i(rpl_fifo_pop),
    .out_data_o (rpl_fifo_out),
    .count_o    (rpl_count)
  );

  // Replay requests and answers in flight (a request answered only after it was sent)
  localparam int unsigned OutstWidth = $clog2(MaxFrames + 2);
  logic [OutstWidth-1:0] outst_q;
  logic [OutstWidth-1:0] outst_d;

  always_comb begin : p_outst
    outst_d = outst_q + OutstWidth'(end_req_valid_o && end_req_ready_i) - OutstWidth'(rpl_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q <= '0;
    end else begin
      outst_q <= outst_d;
    end
  end

  assign idle_o = (tail_count == '0) && (res_count == '0) && (rpl_count == '0) && !req_valid_q &&
                  (outst_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
  `JICE_ASSERT(ResStable_A, res_valid_i && !res_ready_o |=> res_valid_i && $stable(res_i))
  `JICE_ASSERT(ReqStable_A, end_req_valid_o && !end_req_ready_i |=> end_req_valid_o && $stable
                            (end_req_o))
  `JICE_ASSERT(RspStable_A, end_rsp_valid_i && !end_rsp_ready_o |=> end_rsp_valid_i && $stable
                            (end_rsp_i))
  // Every result has its tail record: the core never answers a frame the ingress has not closed
  `JICE_ASSERT(ResHasTail_A, res_valid_i |-> tail_valid)
  `JICE_ASSERT(TailRoom_A, tail_push_i |-> tail_in_ready)
  // A stored replay answer waits for its validated result, which is stored too (the result of a
  // validated frame leaves only with its answer): the store answers in request order and once
  `JICE_ASSERT(RplHasResult_A, 32'(rpl_count) <= 32'(res_count))
  `JICE_ASSERT(RplAnswered_A, rpl_take |-> (outst_q != '0))
  `JICE_ASSERT(PopValid_A, out_pop_i |-> out_valid_o)
  // Protect results carry the ICV with status ST_OK (the port sends no job with an error status)
  `JICE_ASSERT(ProtectOk_A, res_take && !is_validate |-> res_i.status == ST_OK)
  // Premises of the validate hold (jice_inl_pkg, inl_hold_validate): a validated frame's result
  // goes into the request register in the cycle it arrives, unless egress backpressure fills the
  // result FIFO; the store answers the request at most EndRspLatency cycles after it is offered
  // (the request register holds it until then, so an answer is due while it is valid)
`ifndef JICE_NO_ASSERT
  logic [4:0] req_age_q;  // cycles the request has been offered before this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_age_q <= '0;
    end else if (req_valid_q && !end_req_ready_i) begin
      req_age_q <= (req_age_q == '1) ? req_age_q : req_age_q + 1'b1;
    end else begin
      req_age_q <= '0;
    end
  end
  `JICE_ASSERT(EndRspInTime_A, req_valid_q |-> 32'(req_age_q) + 2 <= EndRspLatency)
  `JICE_ASSERT(EndRspTwoAfter_A, end_req_valid_o && end_req_ready_i |=> ##1 end_rsp_valid_i)
`endif

endmodule : jice_inl_result
