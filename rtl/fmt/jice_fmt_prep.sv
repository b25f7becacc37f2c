// Prepared-job buffer of the formatter: the jobs the IV-hash sequencer has finished (context
// response taken, status decided, IV hash sent) wait here for the item generator, each with its
// key material, and the J0 results of the hashed ones wait beside them in hash order.
//
// Depth entries of a job record (fmt_prep_t) and its key material (fmt_key_t: key size, key, H
// powers), and Depth J0 entries filled by the IV hash results (iv_hash_res, in the order the hashes
// were sent, which is job order among the hashed jobs). The item generator pops a job with its
// first item; a hashed job pops the J0 head with it. Key material and J0 are zeroed in the
// cycle their entry is popped, and on key_purge_i every free entry is cleared, so no free entry
// holds a key, H or a J0 (a GHASH of the IV under H). Each entry bank has its own clock gate.
// Latency: a pushed job is at the head one cycle later; a J0 result likewise.
// Handshakes: push only with room_o (from registers), pop only with head_valid_o; the J0 results
// have no back-pressure: every hashed job holds an entry from before its hash is sent, so the J0
// entries never overflow (assertion).
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_fmt_types.svh"
module jice_fmt_prep
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned Depth = 4,  // prepared jobs
  localparam type fmt_prep_t = `JICE_FMT_PREP_T(Cfg),
  localparam type fmt_key_t = `JICE_FMT_KEY_T(Cfg),
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,    // clock gates open for scan
  input  logic         key_purge_i,  // clear every free entry's key material and J0
  // prepared jobs from the IV-hash sequencer
  input  logic         push_i,
  output logic         room_o,
  input  fmt_prep_t    push_rec_i,
  input  fmt_key_t     push_key_i,
  // IV hash results, in the order the hashes were sent
  input  logic         j0_push_i,
  input  logic [127:0] j0_i,
  // head to the item generator
  output logic         head_valid_o,
  output fmt_prep_t    head_o,
  output fmt_key_t     head_key_o,
  output logic         j0_valid_o,
  output logic [127:0] j0_o,
  input  logic         pop_i
);

  `JICE_STATIC_ASSERT(DepthCheck_A, (Depth >= 2) && (Depth <= 8), "Depth must be 2..8")

  function automatic logic [PtrWidth-1:0] ptr_after(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control: entry valid bits and pointers of the jobs and of the J0 results
  // ---------------------------------------------------------------------------------------------
  logic [Depth-1:0] valid_d;
  logic [Depth-1:0] valid_q;
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [Depth-1:0] j0_valid_d;
  logic [Depth-1:0] j0_valid_q;
  logic [PtrWidth-1:0] j0_wr_ptr_d;
  logic [PtrWidth-1:0] j0_wr_ptr_q;
  logic [PtrWidth-1:0] j0_rd_ptr_d;
  logic [PtrWidth-1:0] j0_rd_ptr_q;
  logic [Depth-1:0] push_oh;
  logic [Depth-1:0] pop_oh;
  logic [Depth-1:0] j0_push_oh;
  logic [Depth-1:0] j0_pop_oh;
  logic j0_pop;

  // Entry registers, read by pointer (each entry's registers sit in its own generate block)
  fmt_prep_t rec_rd[Depth];
  fmt_key_t key_rd[Depth];
  logic [127:0] j0_rd[Depth];

  assign room_o       = !(&valid_q);
  assign head_valid_o = valid_q[rd_ptr_q];
  assign head_o       = rec_rd[rd_ptr_q];
  assign head_key_o   = key_rd[rd_ptr_q];
  assign j0_valid_o   = j0_valid_q[j0_rd_ptr_q];
  assign j0_o         = j0_rd[j0_rd_ptr_q];
  // A hashed job leaves with its J0
  assign j0_pop       = pop_i && head_o.hashed;

  always_comb begin
    push_oh              = '0;
    pop_oh               = '0;
    j0_push_oh           = '0;
    j0_pop_oh            = '0;
    push_oh[wr_ptr_q]    = push_i;
    pop_oh[rd_ptr_q]     = pop_i;
    j0_push_oh[j0_wr_ptr_q] = j0_push_i;
    j0_pop_oh[j0_rd_ptr_q]  = j0_pop;
  end

  always_comb begin
    valid_d     = (valid_q | push_oh) & ~pop_oh;
    j0_valid_d  = (j0_valid_q | j0_push_oh) & ~j0_pop_oh;
    wr_ptr_d    = push_i ? ptr_after(wr_ptr_q) : wr_ptr_q;
    rd_ptr_d    = pop_i ? ptr_after(rd_ptr_q) : rd_ptr_q;
    j0_wr_ptr_d = j0_push_i ? ptr_after(j0_wr_ptr_q) : j0_wr_ptr_q;
    j0_rd_ptr_d = j0_pop ? ptr_after(j0_rd_ptr_q) : j0_rd_ptr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      j0_valid_q  <= '0;
      j0_wr_ptr_q <= '0;
      j0_rd_ptr_q <= '0;
    end else begin
      valid_q     <= valid_d;
      wr_ptr_q    <= wr_ptr_d;
      rd_ptr_q    <= rd_ptr_d;
      j0_valid_q  <= j0_valid_d;
      j0_wr_ptr_q <= j0_wr_ptr_d;
      j0_rd_ptr_q <= j0_rd_ptr_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry banks, each on its own clock gate. The key material and J0 banks load the pushed
  // value, or zero when their entry is popped or, while free, on a key purge.
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    fmt_prep_t    rec_q;
    logic         rec_clk;
    fmt_key_t     key_q;
    logic         key_clk;
    logic         key_en;
    fmt_key_t     key_d;
    logic [127:0] j0_q;
    logic         j0_clk;
    logic         j0_en;
    logic [127:0] j0_d;

    assign key_en = push_oh[i] || pop_oh[i] || (key_purge_i && !valid_q[i]);
    assign key_d  = push_oh[i] ? push_key_i : '0;
    assign j0_en  = j0_push_oh[i] || j0_pop_oh[i] || (key_purge_i && !j0_valid_q[i]);
    assign j0_d   = j0_push_oh[i] ? j0_i : '0;

    jice_clk_gate u_rec_cg (
      .clk_i    (clk_i),
      .en_i     (push_oh[i]),
      .test_en_i(test_en_i),
      .clk_o    (rec_clk)
    );

    always_ff @(posedge rec_clk) begin
      rec_q <= push_rec_i;
    end

    jice_clk_gate u_key_cg (
      .clk_i    (clk_i),
      .en_i     (key_en),
      .test_en_i(test_en_i),
      .clk_o    (key_clk)
    );

    always_ff @(posedge key_clk) begin
      key_q <= key_d;
    end

    jice_clk_gate u_j0_cg (
      .clk_i    (clk_i),
      .en_i     (j0_en),
      .test_en_i(test_en_i),
      .clk_o    (j0_clk)
    );

    always_ff @(posedge j0_clk) begin
      j0_q <= j0_d;
    end

    assign rec_rd[i] = rec_q;
    assign key_rd[i] = key_q;
    assign j0_rd[i]  = j0_q;
  end

  `JICE_ASSERT(PushRoom_A, push_i |-> room_o)
  `JICE_ASSERT(PushFree_A, push_i |-> !valid_q[wr_ptr_q])
  `JICE_ASSERT(PopValid_A, pop_i |-> head_valid_o)
  // A hashed job leaves only with its J0; a J0 result always finds a free entry
  `JICE_ASSERT(PopWithJ0_A, j0_pop |-> j0_valid_o)
  `JICE_ASSERT(J0Room_A, j0_push_i |-> !j0_valid_q[j0_wr_ptr_q])
  `JICE_ASSERT(J0WithinJobs_A, $countones(j0_valid_q) <= $countones(valid_q))
  // Entries stay in ring order: the valid entries are the ones from rd_ptr to wr_ptr
  `JICE_ASSERT(HeadValidRing_A, (valid_q != '0) |-> valid_q[rd_ptr_q])
`ifndef JICE_NO_ASSERT
  // Entry counts from the pointers, apart from the valid bits: a push or pop that sets or clears
  // other than exactly its own entry breaks the equality
  logic [Depth-1:0] hashed_valid;
  logic [PtrWidth:0] ring_cnt;
  logic [PtrWidth:0] j0_ring_cnt;
  logic ring_ok;
  logic j0_ring_ok;

  always_comb begin : p_ring_count
    ring_cnt    = (wr_ptr_q >= rd_ptr_q) ? (PtrWidth + 1)'(wr_ptr_q - rd_ptr_q) :
                  (PtrWidth + 1)'(Depth) - (PtrWidth + 1)'(rd_ptr_q) + (PtrWidth + 1)'(wr_ptr_q);
    j0_ring_cnt = (j0_wr_ptr_q >= j0_rd_ptr_q) ? (PtrWidth + 1)'(j0_wr_ptr_q - j0_rd_ptr_q) :
                  (PtrWidth + 1)'(Depth) - (PtrWidth + 1)'(j0_rd_ptr_q) +
                  (PtrWidth + 1)'(j0_wr_ptr_q);
  end

  for (genvar i = 0; i < Depth; i++) begin : g_hashed_valid
    assign hashed_valid[i] = valid_q[i] && rec_rd[i].hashed;
  end

  // A full ring has equal pointers, as an empty one
  assign ring_ok    = ($countones(valid_q) == ring_cnt) || ((&valid_q) && (wr_ptr_q == rd_ptr_q));
  assign j0_ring_ok = ($countones(j0_valid_q) == j0_ring_cnt) ||
                      ((&j0_valid_q) && (j0_wr_ptr_q == j0_rd_ptr_q));

  `JICE_ASSERT(RingCount_A, ring_ok)
  `JICE_ASSERT(J0RingCount_A, j0_ring_ok)
  // Every J0 result belongs to a hashed job still waiting here
  `JICE_ASSERT(J0WithinHashed_A, $countones(j0_valid_q) <= $countones(hashed_valid))
`endif

endmodule : jice_fmt_prep
