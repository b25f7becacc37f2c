// Job tag table of the formatter: allocation, release and the context-in-use query.
//
// A tag is allocated when the formatter takes a job (lowest free tag, alloc_tag_o is valid while
// free_any_o is high and comes from registers only) and released when the job result leaves the
// crypto core (rel_i). Between the two the entry holds the job's context number; the entry
// counts as "using its context" from the cycle after the item generator accepted the job's
// context response (use_i) until the release.
// Query timing: busy_o is registered. It reflects use_i transfers of two cycles before and the
// query of one cycle before; the context store waits that long after the last response of a
// context left it before it samples busy_o (install interlock).
module jice_fmt_tags
  import jice_cfg_pkg::*;
  import jice_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // allocation by the intake
  output logic                   free_any_o,
  output logic [JobTagWidth-1:0] alloc_tag_o,
  input  logic                   alloc_i,
  input  logic [CtxIdxWidth-1:0] alloc_ctx_i,
  // the item generator accepted the context of a job
  input  logic                   use_i,
  input  logic [JobTagWidth-1:0] use_tag_i,
  // release: the job result left the crypto core
  input  logic                   rel_i,
  input  logic [JobTagWidth-1:0] rel_tag_i,
  // context-in-use query of the context store
  input  logic [CtxIdxWidth-1:0] query_i,
  output logic                   busy_o,
  // no tag allocated
  output logic                   idle_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(MaxJobsCheck_A,
                      (MaxJobs >= 4) && (MaxJobs <= 32) && ((MaxJobs & (MaxJobs - 1)) == 0),
                      "MaxJobs must be 4, 8, 16 or 32")
  `JICE_STATIC_ASSERT(UserWidthCheck_A, UserWidth >= JobTagWidth,
                      "the read user field must hold a job tag")

  logic [MaxJobs-1:0] free_d, free_q;
  logic [MaxJobs-1:0] used_d, used_q;
  logic [CtxIdxWidth-1:0] ctx_q[MaxJobs];
  logic [MaxJobs-1:0] alloc_oh, use_oh, rel_oh;
  logic [MaxJobs-1:0] match;
  logic busy_d, busy_q;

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
    use_oh   = '0;
    rel_oh   = '0;
    alloc_oh[alloc_tag_o] = alloc_i;
    use_oh[use_tag_i]     = use_i;
    rel_oh[rel_tag_i]     = rel_i;
  end

  always_comb begin
    free_d = (free_q & ~alloc_oh) | rel_oh;
    used_d = (used_q | use_oh) & ~rel_oh;
  end

  // Parallel compare of every entry in use against the query
  always_comb begin
    for (int i = 0; i < MaxJobs; i++) begin
      match[i] = used_q[i] && (ctx_q[i] == query_i);
    end
    busy_d = |match;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      used_q <= '0;
      busy_q <= 1'b0;
    end else begin
      free_q <= free_d;
      used_q <= used_d;
      busy_q <= busy_d;
    end
  end

  for (genvar i = 0; i < MaxJobs; i++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (alloc_oh[i]) begin
        ctx_q[i] <= alloc_ctx_i;
      end
    end
  end

  assign busy_o = busy_q;

  `JICE_ASSERT(AllocFree_A, alloc_i |-> free_any_o)
  `JICE_ASSERT(AllocOneHot_A, $onehot0(alloc_oh))
  `JICE_ASSERT(ReleaseAllocated_A, rel_i |-> !free_q[rel_tag_i])
  `JICE_ASSERT(UseAllocated_A, use_i |-> !free_q[use_tag_i] && !used_q[use_tag_i])
  `JICE_ASSERT(UseNotReleased_A, !(use_i && rel_i && (use_tag_i == rel_tag_i)))
  `JICE_ASSERT(UsedOnlyAllocated_A, (used_q & free_q) == '0)

endmodule : jice_fmt_tags
