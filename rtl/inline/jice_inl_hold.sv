// Egress hold of the inline port (fixed-latency AES): releases a frame's first egress beat once
// the frame has aged Delay cycles since its J0 item, where a cycle of the frame's item phase
// (J0 taken to its last item taken) in which the core took no item of it does not count.
//
// Items enter the core one frame at a time, so one frame at most is in its item phase: its age
// is a counter. A frame's age rises by one in every cycle after its J0 except the cycles of its
// item phase without an item taken (a stalled or starved item stream: the frame's tail is late
// by as many cycles, and so is its release). At the end of the item phase the frame's age moves
// into a delay line per direction (one bit per age), where it rises every cycle; when it reaches
// Delay - 2 the direction's count of released frames rises (a frame whose item phase is still
// running is released from its counter). A frame of that direction that starts in the egress
// lowers the count; frames start in order and their J0 items were taken in order, so within a
// direction the oldest release belongs to the oldest frame not yet started. A frame may start
// before its release (the whole frame was ready): the count then goes below zero until the
// release comes. released_o[d] = count of direction d above zero.
// Latency: with an item every cycle of the item phase, a J0 taken in cycle t releases its frame
// from cycle t + Delay - 1, and its first beat is on the port at t + Delay.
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
  // an inline item taken by the core: J0, the frame's last item, the frame's direction
  input  logic       item_taken_i,
  input  logic       item_j0_i,
  input  logic       item_last_i,
  input  logic       item_dir_i,
  // a frame with crypto work starts in the egress, with its direction
  input  logic       start_i,
  input  logic       start_dir_i,
  // the oldest unstarted frame of direction d (protect 0, validate 1) may start
  output logic [1:0] released_o,
  // the frame in its item phase has started in the egress: its items must not stall (checks)
  output logic       phase_started_o
);

  `JICE_STATIC_ASSERT(DelayCheck_A, (ProtectDelay >= 4) && (ValidateDelay >= 4),
                      "ProtectDelay and ValidateDelay must be at least 4")
  `JICE_STATIC_ASSERT(FramesCheck_A, MaxFrames >= 1, "MaxFrames must be at least 1")

  // The release is seen one cycle after the count register: a frame is released when its age
  // reaches Delay - 2 (the age of a frame is 1 in the cycle after its J0)
  localparam int unsigned LineLen[2] = '{ProtectDelay - 2, ValidateDelay - 2};
  localparam int unsigned MaxLen = (ProtectDelay > ValidateDelay) ? ProtectDelay - 2 :
                                                                    ValidateDelay - 2;
  localparam int unsigned AgeWidth = $clog2(MaxLen + 2);
  localparam logic signed [CntWidth-1:0] CntMax = CntWidth'(MaxFrames);

  // -----------------------------------------------------------------------------------------------
  // The frame in its item phase
  // -----------------------------------------------------------------------------------------------
  logic                phase_q;  // between the frame's J0 and its last item
  logic                phase_d;
  logic                ph_dir_q;
  logic                ph_dir_d;
  logic [AgeWidth-1:0] age_q;  // cycles since J0 without the stalled ones, saturating
  logic [AgeWidth-1:0] age_d;
  logic                advance;  // the frame ages in this cycle
  logic [AgeWidth-1:0] ph_len;
  logic                ph_release;  // the frame is released from its counter in this cycle
  logic                ph_released;  // its counter released it already
  logic                ph_end;  // its last item is taken in this cycle
  logic                ph_insert;  // its age moves into the delay line
  // A frame of one slot (a validated frame of 16 bytes: its J0 rides its LEN item) has no item
  // phase: it enters its direction's delay line at age 0 in the cycle of that slot
  logic                one_slot;

  assign ph_len      = ph_dir_q ? AgeWidth'(LineLen[1]) : AgeWidth'(LineLen[0]);
  assign advance     = !phase_q || item_taken_i;
  assign ph_release  = phase_q && advance && (age_q == ph_len);
  assign ph_released = phase_q && (age_q > ph_len);
  assign ph_end      = phase_q && item_taken_i && item_last_i;
  assign ph_insert   = ph_end && (age_q < ph_len);
  assign one_slot    = item_taken_i && item_j0_i && item_last_i;

  always_comb begin : p_phase
    phase_d  = phase_q;
    ph_dir_d = ph_dir_q;
    age_d    = age_q;
    if (phase_q && advance && (age_q <= ph_len)) begin
      age_d = age_q + 1'b1;
    end
    if (ph_end) begin
      phase_d = 1'b0;
    end
    if (item_taken_i && item_j0_i && !item_last_i) begin
      phase_d  = 1'b1;
      ph_dir_d = item_dir_i;
      age_d    = AgeWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= 1'b0;
      ph_dir_q <= 1'b0;
      age_q    <= '0;
    end else begin
      phase_q  <= phase_d;
      ph_dir_q <= ph_dir_d;
      age_q    <= age_d;
    end
  end

  // Frames whose J0 was taken and that have not started in the egress: none left means the
  // frame in its item phase has started
  localparam int unsigned PendWidth = $clog2(MaxFrames + 2);
  logic [PendWidth-1:0] pending_q;
  logic [PendWidth-1:0] pending_d;

  always_comb begin : p_pending
    pending_d = pending_q + PendWidth'(item_taken_i && item_j0_i) - PendWidth'(start_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  assign phase_started_o = phase_q && (pending_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Delay lines (bit i: a frame of age i + 1) and release counts, per direction
  // -----------------------------------------------------------------------------------------------
  logic signed [CntWidth-1:0] cnt_q[2];
  logic signed [CntWidth-1:0] cnt_d[2];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    localparam int unsigned Len = LineLen[d];
    logic [Len-1:0] line_q;
    logic [Len-1:0] line_d;
    logic [Len-1:0] line_ins;
    logic           line_out;
    logic           ph_out;

    // The frame at the end of its item phase enters at its age: it is older than every frame
    // behind it in the line is young, and younger than those ahead, so no two frames meet
    always_comb begin : p_line_ins
      line_ins = '0;
      for (int unsigned i = 0; i < Len; i++) begin
        line_ins[i] = ph_insert && (ph_dir_q == 1'(d)) && (age_q == AgeWidth'(i));
      end
      line_ins[0] = line_ins[0] || (one_slot && (item_dir_i == 1'(d)));
    end

    assign line_d = {line_q[Len-2:0], 1'b0} | line_ins;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q <= '0;
      end else begin
        line_q <= line_d;
      end
    end

    assign line_out = line_q[Len-1];
    assign ph_out   = ph_release && (ph_dir_q == 1'(d));

    always_comb begin : p_cnt
      cnt_d[d] = cnt_q[d] + CntWidth'(line_out) + CntWidth'(ph_out) -
                 CntWidth'(start_i && (start_dir_i == 1'(d)));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[d] <= '0;
      end else begin
        cnt_q[d] <= cnt_d[d];
      end
    end

    assign released_o[d] = (cnt_q[d] > 0);

    // The count stays within the frames in flight; a frame enters the line at a free age and
    // one release per cycle at most comes out (the line and the counter never both)
    `JICE_ASSERT(CntRange_A, (cnt_q[d] <= CntMax) && (cnt_q[d] >= -CntMax))
    `JICE_ASSERT(LineFree_A, (line_ins & {line_q[Len-2:0], 1'b0}) == '0)
    `JICE_ASSERT(OneRelease_A, !(line_out && ph_out))
  end

  // Item phases follow the frame order: a J0 only after the previous frame's last item, and a
  // frame's last item only in its item phase
  `JICE_ASSERT(J0OutsidePhase_A, item_taken_i && item_j0_i |-> !phase_q)
  `JICE_ASSERT(LastInPhase_A, item_taken_i && item_last_i && !item_j0_i |-> phase_q)
  `JICE_ASSERT(AgeRange_A, age_q <= AgeWidth'(MaxLen + 1))
  // A frame starts only after its J0 (its release or its result follows the J0)
  `JICE_ASSERT(StartAfterJ0_A, start_i |-> (pending_q != '0) || (item_taken_i && item_j0_i))
  `JICE_ASSERT(PendingRange_A, pending_q <= PendWidth'(MaxFrames))
  // A started frame is released: it never starts ahead of its age
  `JICE_ASSERT(StartedReleased_A, phase_started_o |-> ph_released || !phase_q)

endmodule : jice_inl_hold
