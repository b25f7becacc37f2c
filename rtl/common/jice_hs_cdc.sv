// Request/acknowledge (four-phase) clock domain crossing of one word at a time.
//
// The source registers the word and raises req; the destination sees req through jice_sync,
// registers the word (stable since req rose, two destination cycles earlier), presents it on
// dst_valid_o/dst_data_o and, once taken, raises ack; the source drops req on the synchronized ack,
// the destination drops ack on the synchronized req low, and the source is ready again.
// Latency about two destination cycles; one word per about four cycles of each clock plus
// synchronizer delays. Only src_data_q crosses as data, and it is static while req is high.
// req and ack are dedicated flops (loaded with the decode of the next state), so no decoding
// gate of a state register, which could glitch, drives a synchronizer input.
// Reset: src_rst_ni and dst_rst_ni must be asserted together (released in either order); a
// reset of one side alone re-delivers a word (destination) or loses one (source).
module jice_hs_cdc #(
  parameter type T = logic
) (
  // source domain
  input  logic src_clk_i,
  input  logic src_rst_ni,
  input  logic src_valid_i,
  output logic src_ready_o,
  input  T     src_data_i,
  // destination domain
  input  logic dst_clk_i,
  input  logic dst_rst_ni,
  output logic dst_valid_o,
  input  logic dst_ready_i,
  output T     dst_data_o
);

  `include "jice_assert.svh"

  typedef enum logic [1:0] {
    SRC_IDLE     = 2'd0,
    SRC_REQ      = 2'd1,  // req high, waiting for ack
    SRC_ACK_WAIT = 2'd2   // req low, waiting for ack to fall
  } src_state_e;

  typedef enum logic [1:0] {
    DST_IDLE  = 2'd0,
    DST_VALID = 2'd1,  // word presented, waiting for dst_ready_i
    DST_ACK   = 2'd2   // ack high, waiting for req to fall
  } dst_state_e;

  // ---------------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------------
  src_state_e src_state_d;
  src_state_e src_state_q;
  T           src_data_q;
  logic       src_req_d;
  logic       src_req_q;  // drives the request synchronizer
  logic       src_ack_sync;
  logic       src_take;

  assign src_ready_o = (src_state_q == SRC_IDLE);
  assign src_take    = src_valid_i && src_ready_o;
  assign src_req_d   = (src_state_d == SRC_REQ);

  always_comb begin
    src_state_d = src_state_q;
    unique case (src_state_q)
      SRC_IDLE:     if (src_take)      src_state_d = SRC_REQ;
      SRC_REQ:      if (src_ack_sync)  src_state_d = SRC_ACK_WAIT;
      SRC_ACK_WAIT: if (!src_ack_sync) src_state_d = SRC_IDLE;
      default:      src_state_d = SRC_IDLE;
    endcase
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_state_q <= SRC_IDLE;
      src_req_q   <= 1'b0;
    end else begin
      src_state_q <= src_state_d;
      src_req_q   <= src_req_d;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_take) begin
      src_data_q <= src_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------------
  dst_state_e dst_state_d;
  dst_state_e dst_state_q;
  T           dst_data_q;
  logic       dst_req_sync;
  logic       dst_ack_d;
  logic       dst_ack_q;  // drives the acknowledge synchronizer
  logic       dst_capture;

  assign dst_capture = (dst_state_q == DST_IDLE) && dst_req_sync;
  assign dst_valid_o = (dst_state_q == DST_VALID);
  assign dst_data_o  = dst_data_q;
  assign dst_ack_d   = (dst_state_d == DST_ACK);

  always_comb begin
    dst_state_d = dst_state_q;
    unique case (dst_state_q)
      DST_IDLE:  if (dst_req_sync)  dst_state_d = DST_VALID;
      DST_VALID: if (dst_ready_i)   dst_state_d = DST_ACK;
      DST_ACK:   if (!dst_req_sync) dst_state_d = DST_IDLE;
      default:   dst_state_d = DST_IDLE;
    endcase
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_state_q <= DST_IDLE;
      dst_ack_q   <= 1'b0;
    end else begin
      dst_state_q <= dst_state_d;
      dst_ack_q   <= dst_ack_d;
    end
  end

  // The source word is static while req is high: sampling it here is safe
  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------------------------
  jice_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_req_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_req_q),
    .q_o   (dst_req_sync)
  );

  jice_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_ack_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_ack_q),
    .q_o   (src_ack_sync)
  );

  `JICE_ASSERT(SrcDataStable_A, src_req_q && $past(src_req_q) |-> $stable(src_data_q), src_clk_i,
               src_rst_ni)
  // The dedicated flops follow their states
  `JICE_ASSERT(SrcReqFlop_A, src_req_q == (src_state_q == SRC_REQ), src_clk_i, src_rst_ni)
  `JICE_ASSERT(DstAckFlop_A, dst_ack_q == (dst_state_q == DST_ACK), dst_clk_i, dst_rst_ni)
  `JICE_ASSERT(DstHold_A, dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(dst_data_o),
               dst_clk_i, dst_rst_ni)

endmodule : jice_hs_cdc
