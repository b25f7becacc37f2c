// Credit counter of one FIFO that is written without a stall (behind the AES pipeline).
//
// Starts with Depth credits. A credit is taken when an item that will write the FIFO is admitted
// (take_i, only while avail_o) and returned when the entry leaves the FIFO (give_i). So the
// entries in the FIFO plus the items in flight towards it never exceed Depth.
// Latency: a returned credit is available the next cycle; avail_o comes from a register.
// Handshakes: none (no ready); take_i only while avail_o, and give_i never returns more than
// Depth credits (assertions).
module jice_gcm_credit #(
  parameter int unsigned  Depth    = 4,
  localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                take_i,   // an admitted item will write one entry
  input  logic                give_i,   // an entry left the FIFO
  output logic                avail_o,  // at least one credit
  output logic                full_o    // every credit returned: nothing in flight or stored
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(DepthRange_A, Depth >= 1, "Depth must be at least 1")

  logic [CntWidth-1:0] cnt_d;
  logic [CntWidth-1:0] cnt_q;

  always_comb begin : p_count
    cnt_d = cnt_q;
    if (take_i && !give_i) begin
      cnt_d = cnt_q - 1'b1;
    end else if (give_i && !take_i) begin
      cnt_d = cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= CntWidth'(Depth);
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign avail_o = (cnt_q != '0);
  assign full_o  = (cnt_q == CntWidth'(Depth));

  `JICE_ASSERT(TakeAvail_A, take_i |-> avail_o)
  `JICE_ASSERT(GiveRange_A, give_i && !take_i |-> !full_o)
  // The count cannot exceed Depth by construction when Depth + 1 is a power of two
  if ((2 ** CntWidth) - 1 != Depth) begin : g_count_range
    `JICE_ASSERT(CountRange_A, cnt_q <= CntWidth'(Depth))
  end

endmodule : jice_gcm_credit
