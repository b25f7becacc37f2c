// Open inline frames of the context store: a FIFO of their context numbers (frames finish in
// the order they started) with a mark per entry, for the drain of a key-load operation.
//
// push_i appends the context of a frame; pop_i removes the oldest one (the frame finished).
// mark_i marks, in one cycle, every open frame of context mark_ctx_i (every open frame with
// mark_all_i), including a frame pushed in the same cycle and excluding one popped in it: a
// parallel compare of the entries, no search. A mark stays with its entry until the entry is
// popped; head_marked_o tells whether the oldest frame is marked, any_marked_o whether any is.
// room_o is high while at least two entries are free (a push may be decided one cycle after
// the room was seen). The entry at the write pointer takes push_ctx_i in every cycle in which it
// is free, push or not, so that push_i (decided late in its cycle) drives the entry state only
// and not the enables of the stored context numbers.
// Latency: the entry state is registered; head, marks and room are read from registers.
// Handshakes: push only with room for it, pop only when an entry is open (asserted).
`include "jice_assert.svh"
module jice_ctx_frames #(
  parameter int unsigned Depth = 32,
  parameter int unsigned CtxWidth = 8,
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // frames that start and finish
  input  logic                push_i,
  input  logic [CtxWidth-1:0] push_ctx_i,
  input  logic                pop_i,
  // marks of the open frames of one context (or of all)
  input  logic                mark_i,
  input  logic                mark_all_i,
  input  logic [CtxWidth-1:0] mark_ctx_i,
  // state
  output logic                head_valid_o,
  output logic [CtxWidth-1:0] head_ctx_o,
  output logic                head_marked_o,
  output logic                any_marked_o,
  output logic                room_o
);

  `JICE_STATIC_ASSERT(DepthCheck_A, (Depth >= 4) && (Depth <= 256), "Depth must be 4..256")
  `JICE_STATIC_ASSERT(CtxWidthCheck_A, (CtxWidth >= 1) && (CtxWidth <= 8), "CtxWidth must be 1..8")

  logic [CtxWidth-1:0] ctx_q [Depth];
  logic [Depth-1:0] open_d;  // entry holds an open frame
  logic [Depth-1:0] open_q;
  logic [Depth-1:0] marked_d;
  logic [Depth-1:0] marked_q;
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CntWidth-1:0] count_d;
  logic [CntWidth-1:0] count_q;
  logic [Depth-1:0] push_sel;  // one-hot: the entry written by a push
  logic [Depth-1:0] free_sel;  // one-hot or zero: the entry at the write pointer, when free
  logic [Depth-1:0] pop_sel;   // one-hot: the entry freed by a pop
  logic [Depth-1:0] ctx_match;

  function automatic logic [PtrWidth-1:0] ptr_next(logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    push_sel = '0;
    pop_sel  = '0;
    free_sel = '0;
    push_sel[wr_ptr_q] = push_i;
    pop_sel[rd_ptr_q]  = pop_i;
    free_sel[wr_ptr_q] = !open_q[wr_ptr_q];
  end

  // Entries of the marked context: the stored ones, and the free one at the write pointer with
  // the context a push in this cycle brings (it counts only when pushed)
  for (genvar i = 0; i < Depth; i++) begin : g_match
    assign ctx_match[i] = mark_all_i ||
                          (free_sel[i] ? (push_ctx_i == mark_ctx_i) : (ctx_q[i] == mark_ctx_i));
  end

  always_comb begin
    open_d   = (open_q | push_sel) & ~pop_sel;
    marked_d = marked_q & ~pop_sel;
    if (mark_i) begin
      marked_d = marked_d | ((open_q | push_sel) & ~pop_sel & ctx_match);
    end
  end

  always_comb begin
    wr_ptr_d = push_i ? ptr_next(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d = pop_i ? ptr_next(rd_ptr_q) : rd_ptr_q;
    count_d  = count_q + CntWidth'(push_i) - CntWidth'(pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      marked_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      open_q   <= open_d;
      marked_q <= marked_d;
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (free_sel[i]) begin
        ctx_q[i] <= push_ctx_i;
      end
    end
  end

  assign head_valid_o  = open_q[rd_ptr_q];
  assign head_ctx_o    = ctx_q[rd_ptr_q];
  assign head_marked_o = marked_q[rd_ptr_q];
  assign any_marked_o  = |marked_q;
  assign room_o        = (32'(count_q) + 2 <= Depth);

  `JICE_ASSERT(PushRoom_A, push_i |-> 32'(count_q) < Depth)
  `JICE_ASSERT(PushFree_A, push_i |-> (push_sel & ~free_sel) == '0)
  `JICE_ASSERT(PopOpen_A, pop_i |-> head_valid_o)
  // The entry state follows the count: marks only on open entries
  `JICE_ASSERT(CountOpen_A, 32'(count_q) == 32'($countones(open_q)))
  `JICE_ASSERT(MarkOpen_A, (marked_q & ~open_q) == '0)

endmodule : jice_ctx_frames
