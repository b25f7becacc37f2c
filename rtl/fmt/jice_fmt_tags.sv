// Job tag table of the formatter: allocation, release and the tag vector of the context store's
// install interlock.
//
// A tag is allocated when the formatter takes a job (lowest free tag, alloc_tag_o is valid while
// free_any_o is high and comes from registers only) and released when the job result leaves the
// crypto core (rel_i). Between the two the entry holds the job's context number; it has read its
// context from the cycle after the context store took its context read (read_i) until the
// release.
// Tag vector (context store specification, section "Drain after the write"): busy_tags_o[t] in
// cycle X is set when tag t read its context before X and was not released before X, and in
// cycle X - 1 query_all_i was set or the entry's context equalled query_i (a registered compare,
// per tag).
// Latency: a tag released in cycle X can be allocated from X + 1; busy_tags_o answers a query
// one cycle later.
// Handshakes: no ready; alloc_i only while free_any_o, read_i once per allocated tag, rel_i
// only for an allocated tag (assertions).
`include "jice_assert.svh"
module jice_fmt_tags
  import jice_cfg_pkg::*;
  import jice_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam int unsigned MaxJobs = Cfg.MaxJobs,
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // allocation by the intake
  output logic                   free_any_o,
  output logic [JobTagWidth-1:0] alloc_tag_o,
  input  logic                   alloc_i,
  input  logic [CtxIdxWidth-1:0] alloc_ctx_i,
  // the context store took the context read of a job
  input  logic                   read_i,
  input  logic [JobTagWidth-1:0] read_tag_i,
  // release: the job result left the crypto core
  input  logic                   rel_i,
  input  logic [JobTagWidth-1:0] rel_tag_i,
  // tags that read the queried context (every context with query_all_i)
  input  logic [CtxIdxWidth-1:0] query_i,
  input  logic                   query_all_i,
  output logic [MaxJobs-1:0]     busy_tags_o,
  // no tag allocated
  output logic                   idle_o
);

  `JICE_STATIC_ASSERT(MaxJobsCheck_A,
                      (MaxJobs >= 4) && (MaxJobs <= 32) && ((MaxJobs & (MaxJobs - 1)) == 0),
                      "Cfg.MaxJobs must be 4, 8, 16 or 32")
  `JICE_STATIC_ASSERT(UserWidthCheck_A, UserWidth >= JobTagWidth,
                      "the read user field must hold a job tag of Cfg.MaxJobs")

  logic [MaxJobs-1:0] free_d;
  logic [MaxJobs-1:0] free_q;
  logic [MaxJobs-1:0] read_d;
  logic [MaxJobs-1:0] read_q;
  logic [CtxIdxWidth-1:0] ctx_q[MaxJobs];
  logic [MaxJobs-1:0] alloc_oh;
  logic [MaxJobs-1:0] read_oh;
  logic [MaxJobs-1:0] rel_oh;
  logic [MaxJobs-1:0] match_d;
  logic [MaxJobs-1:0] match_q;

  // Lowest free tag (priority encoder over the free vector register)
  always_comb begin
    alloc_tag_o = '0;
    for (int i = MaxJobs - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        alloc_tag_o = JobTagWidth'(i);
      end
    end
  end

  assign free_any_o = |free_q;
  assign idle_o     = &free_q;

  // One-hot decodes of the three events
  always_comb begin
    alloc_oh = '0;
    read_oh  = '0;
    rel_oh   = '0;
    alloc_oh[alloc_tag_o] = alloc_i;
    read_oh[read_tag_i]   = read_i;
    rel_oh[rel_tag_i]     = rel_i;
  end

  always_comb begin
    free_d = (free_q & ~alloc_oh) | rel_oh;
    read_d = (read_q | read_oh) & ~rel_oh;
  end

  // Parallel compare of every entry against the query, registered
  always_comb begin
    for (int i = 0; i < MaxJobs; i++) begin
      match_d[i] = query_all_i || (ctx_q[i] == query_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '1;
      read_q  <= '0;
      match_q <= '0;
    end else begin
      free_q  <= free_d;
      read_q  <= read_d;
      match_q <= match_d;
    end
  end

  for (genvar i = 0; i < MaxJobs; i++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (alloc_oh[i]) begin
        ctx_q[i] <= alloc_ctx_i;
      end
    end
  end

  assign busy_tags_o = read_q & match_q;

  `JICE_ASSERT(AllocFree_A, alloc_i |-> free_any_o)
  // An allocation takes exactly the offered free tag, a release frees exactly its own: the free
  // count moves by one per event
  `JICE_ASSERT(AllocTagFree_A, alloc_i |-> free_q[alloc_tag_o])
  `JICE_ASSERT(AllocTaken_A, alloc_i |=> !free_q[$past(alloc_tag_o)])
`ifndef JICE_NO_ASSERT
  int free_cnt;
  int free_step;

  assign free_cnt  = $countones(free_q);
  assign free_step = int'(rel_i) - int'(alloc_i);

  `JICE_ASSERT(FreeCount_A, ##1 free_cnt == $past(free_cnt + free_step))
`endif
  `JICE_ASSERT(ReleaseAllocated_A, rel_i |-> !free_q[rel_tag_i])
  // A job reads its context once, after its allocation and before its release
  `JICE_ASSERT(ReadAllocated_A, read_i |-> !free_q[read_tag_i] && !read_q[read_tag_i])
  `JICE_ASSERT(ReadNotReleased_A, !(read_i && rel_i && (read_tag_i == rel_tag_i)))
  `JICE_ASSERT(ReadOnlyAllocated_A, (read_q & free_q) == '0)

endmodule : jice_fmt_tags
