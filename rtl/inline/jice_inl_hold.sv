// Egress hold of the inline port: releases a frame's first egress beat a fixed delay after the
// frame's J0 item was taken by the crypto core (fixed-latency AES).
//
// One delay line per direction carries a pulse for each J0 taken; when it leaves the line, the
// direction's count of released frames rises; a frame of that direction that starts in the
// egress lowers it. Frames start in order and their J0 items were taken in order, so within a
// direction the oldest pulse belongs to the oldest frame not yet started. A frame may start
// before its pulse (the whole frame was ready): the count then goes below zero until the pulse
// comes out. released_o[d] = count of direction d above zero.
// Latency: a J0 taken in cycle t releases its frame from cycle t + Delay - 1; the egress starts
// the frame in that cycle and its first beat is on the port at t + Delay.
// Handshakes: none (pulses).
`include "jice_assert.svh"
module jice_inl_hold #(
  parameter int unsigned ProtectDelay = 68,  // J0 taken -> first egress beat, protect
  parameter int unsigned ValidateDelay = 73,  // J0 taken -> first egress beat, validate
  parameter int unsigned MaxFrames = 16,  // frames in the port
  localparam int unsigned CntWidth = $clog2(MaxFrames + 1) + 1  // signed count
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  // a J0 item taken by the core, with the frame's direction
  input  logic       j0_done_i,
  input  logic       j0_dir_i,
  // a frame with crypto work starts in the egress, with its direction
  input  logic       start_i,
  input  logic       start_dir_i,
  // the oldest unstarted frame of direction d (protect 0, validate 1) may start
  output logic [1:0] released_o
);

  `JICE_STATIC_ASSERT(DelayCheck_A, (ProtectDelay >= 3) && (ValidateDelay >= 3),
                      "ProtectDelay and ValidateDelay must be at least 3")
  `JICE_STATIC_ASSERT(FramesCheck_A, MaxFrames >= 1, "MaxFrames must be at least 1")

  // The line output is seen one cycle after the count register: lines are Delay - 2 long
  localparam int unsigned LineLen[2] = '{ProtectDelay - 2, ValidateDelay - 2};
  localparam logic signed [CntWidth-1:0] CntMax = CntWidth'(MaxFrames);

  logic signed [CntWidth-1:0] cnt_q[2];
  logic signed [CntWidth-1:0] cnt_d[2];
  logic [1:0]                 line_out;

  for (genvar d = 0; d < 2; d++) begin : g_dir
    localparam int unsigned Len = LineLen[d];
    logic [Len-1:0] line_q;
    logic [Len-1:0] line_d;
    logic           line_in;

    assign line_in = j0_done_i && (j0_dir_i == 1'(d));

    if (Len == 1) begin : g_one
      assign line_d = line_in;
    end else begin : g_many
      assign line_d = {line_q[Len-2:0], line_in};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q <= '0;
      end else begin
        line_q <= line_d;
      end
    end

    assign line_out[d] = line_q[Len-1];

    always_comb begin : p_cnt
      cnt_d[d] = cnt_q[d] + CntWidth'(line_out[d]) - CntWidth'(start_i && (start_dir_i == 1'(d)));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[d] <= '0;
      end else begin
        cnt_q[d] <= cnt_d[d];
      end
    end

    assign released_o[d] = (cnt_q[d] > 0);

    // The count stays within the frames in flight
    `JICE_ASSERT(CntRange_A, (cnt_q[d] <= CntMax) && (cnt_q[d] >= -CntMax))
  end

endmodule : jice_inl_hold
