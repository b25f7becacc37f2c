// Context RAM and its port arbitration: one single-port RAM (jice_ram_1p), context reads for the
// formatter in request order, and the writes of the key-load control.
//
// A write takes the port in its cycle (writes have priority; the key-load control issues at
// most one per cycle). A read is accepted when the port is free, reads are not blocked
// (block_i: zeroize all and the sweep after reset) and the context is not the one held by an
// install in progress (hold_valid_i, hold_ctx_i); a read of the held context waits at the head
// and the reads behind it wait too (responses are in request order). Read data sit in the RAM
// output register and move to the response register; a read is accepted only while one of the
// two is free, so ctx_req_ready_o depends on local state and the request alone.
// pend_o: a response of the held context is in the RAM output or the response register.
// Latency: request accepted at t, response valid at t+2. Throughput: one read per cycle.
// Handshakes: valid/ready on requests and responses; the response register is stable.
module jice_ctx_ram
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // context reads
  input  logic                   rd_valid_i,
  output logic                   rd_ready_o,
  input  logic [CtxIdxWidth-1:0] rd_ctx_i,
  // read hold of an install and read block of a zeroize sweep
  input  logic                   hold_valid_i,
  input  logic [CtxIdxWidth-1:0] hold_ctx_i,
  input  logic                   block_i,
  output logic                   pend_o,
  // writes
  input  logic                   wr_valid_i,
  input  logic [CtxIdxWidth-1:0] wr_ctx_i,
  input  ctx_word_t              wr_data_i,
  // context responses
  output logic                   rsp_valid_o,
  input  logic                   rsp_ready_i,
  output jice_ctx_t              rsp_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 2) && (NumContexts <= 256),
                      "NumContexts must be 2..256")
  `JICE_STATIC_ASSERT(WordCheck_A, CtxWordWidth >= CtxUsedBits, "context word too narrow")

  logic rd_held;
  logic rd_accept;
  logic rdv_d, rdv_q;  // the RAM output holds a response not yet moved
  logic [CtxIdxWidth-1:0] rdv_ctx_q;
  logic rsp_valid_d, rsp_valid_q;
  logic [CtxIdxWidth-1:0] rsp_ctx_q;
  jice_ctx_t rsp_q;
  logic move;

  /* verilator lint_off UNUSEDSIGNAL */  // PN, replay and policy fields are not read yet
  ctx_word_t ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_req;
  logic [CtxIdxWidth-1:0] ram_addr;

  assign rd_held    = hold_valid_i && (rd_ctx_i == hold_ctx_i);
  assign rd_ready_o = !wr_valid_i && !block_i && !rd_held && (!rdv_q || !rsp_valid_q);
  assign rd_accept  = rd_valid_i && rd_ready_o;

  assign move = rdv_q && (!rsp_valid_q || rsp_ready_i);

  always_comb begin
    rdv_d = rdv_q;
    if (rd_accept) begin
      rdv_d = 1'b1;
    end else if (move) begin
      rdv_d = 1'b0;
    end
  end

  always_comb begin
    rsp_valid_d = rsp_valid_q;
    if (move) begin
      rsp_valid_d = 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_d = 1'b0;
    end
  end

  assign ram_req  = wr_valid_i || rd_accept;
  assign ram_addr = wr_valid_i ? wr_ctx_i : rd_ctx_i;

  jice_ram_1p #(
    .Depth(NumContexts),
    .Width(CtxWordWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (wr_valid_i),
    .addr_i (ram_addr),
    .wdata_i(wr_data_i),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdv_q       <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rdv_q       <= rdv_d;
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_accept) begin
      rdv_ctx_q <= rd_ctx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      rsp_q     <= ctx_unpack(ram_rdata);
      rsp_ctx_q <= rdv_ctx_q;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;
  assign pend_o      = (rdv_q && (rdv_ctx_q == hold_ctx_i)) ||
                       (rsp_valid_q && (rsp_ctx_q == hold_ctx_i));

  `JICE_ASSERT(ReqStable_A, rd_valid_i && !rd_ready_o |=> rd_valid_i && $stable(rd_ctx_i))
  `JICE_ASSERT(RspStable_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `JICE_ASSERT(NoHeldRead_A, rd_accept |-> !(hold_valid_i && (rd_ctx_i == hold_ctx_i)))
  `JICE_ASSERT(NoBlockedRead_A, rd_accept |-> !block_i && !wr_valid_i)
  `JICE_ASSERT(ReadRange_A, rd_accept |-> 32'(rd_ctx_i) < NumContexts)
  `JICE_ASSERT(WriteRange_A, wr_valid_i |-> 32'(wr_ctx_i) < NumContexts)
  // The RAM output is overwritten only after its response moved on
  `JICE_ASSERT(NoOverwrite_A, rd_accept && rdv_q |-> move)

endmodule : jice_ctx_ram
