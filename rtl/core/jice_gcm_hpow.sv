// H-power tables of the crypto core: the powers H^1..H^q of each data hash, written once when the
// sender has them and read by GHASH when the hash's first block issues.
//
// Look-aside: a table indexed by job tag (Cfg.MaxJobs entries) with a valid bit per entry (set by
// the write, cleared by GHASH's take; only valid entries are read). The tags of the look-aside
// first blocks wait, from the AES output to their issue in GHASH, in a FIFO of TagDepth entries;
// the table reads the head's entry in the cycle the previous head is taken, so GHASH finds the
// next powers without a bubble. Inline: frames come in order, so their sets go to a ring of
// InlSlots entries, read the same way. Taken entries are zeroed lazily through the write port
// in cycles without a set to write (the lowest first; a set written into such an entry replaces
// it), so the writes are never refused for it. key_purge_i gives that zeroing priority over the
// look-aside writes until no taken entry holds data, and re-reads a zeroed entry into an idle read
// register. After reset both tables are zeroed, one entry per cycle with the writes refused.
// Latency: a set written at t is at the GHASH port from t + 2 when its head slot is free.
// Handshakes: valid/ready on the writes and toward GHASH; la_first_i has no ready.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_gcm_hpow
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  parameter int unsigned TagDepth = 16,  // look-aside first blocks between AES and GHASH issue
  parameter int unsigned InlSlots = 4,   // inline sets pushed and not yet taken
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,         // forces the clock gates open (scan)
  input  logic                   key_purge_i,       // zero the idle read registers
  // look-aside H powers from the formatter, one set per normal job
  input  logic                   hpow_valid_i,
  output logic                   hpow_ready_o,
  input  logic [JobTagWidth-1:0] hpow_job_i,
  input  jice_hpow_t             hpow_i,
  // a look-aside first hash block leaves the AES (towards the pending FIFO)
  input  logic                   la_first_i,
  input  logic [JobTagWidth-1:0] la_first_job_i,
  // inline H powers, one set per frame, in frame order
  input  logic                   inl_hpow_valid_i,
  output logic                   inl_hpow_ready_o,
  input  jice_hpow_t             inl_hpow_i,
  // H powers of each stream's next hash towards GHASH
  output logic [NumStreams-1:0]  gh_hpow_valid_o,
  input  logic [NumStreams-1:0]  gh_hpow_ready_i,
  output jice_hpow_t             gh_hpow_o         [NumStreams],
  // no set stored in either table
  output logic                   idle_o
);

  localparam int unsigned Jobs = Cfg.MaxJobs;
  localparam int unsigned HpowBits = $bits(jice_hpow_t);
  localparam int unsigned TagCntWidth = $clog2(TagDepth + 1);
  localparam int unsigned SetCntWidth = $clog2(Jobs + 1);
  localparam int unsigned InlPtrWidth = $clog2(InlSlots);
  localparam int unsigned InlCntWidth = $clog2(InlSlots + 1);
  localparam int unsigned ScrubEntries = (Jobs > InlSlots) ? Jobs : InlSlots;
  localparam int unsigned ScrubWidth = $clog2(ScrubEntries);

  `JICE_STATIC_ASSERT(JobsRange_A, (Jobs >= 2) && ((1 << JobTagWidth) == Jobs),
                      "Cfg.MaxJobs must be a power of two of at least 2 (H-power table)")
  `JICE_STATIC_ASSERT(TagDepth_A, TagDepth >= 2, "TagDepth must be at least 2")
  `JICE_STATIC_ASSERT(InlSlots_A, InlSlots >= 2, "InlSlots must be at least 2")

  // -----------------------------------------------------------------------------------------------
  // Zeroing after reset: entry scrub_ptr_q of each table in each cycle while scrub_q is set; in the
  // second cycle both tables read entry 0 (zeroed in the first), so neither read register keeps
  // a set from before the reset. No set is written and none is read meanwhile.
  // -----------------------------------------------------------------------------------------------
  logic                  scrub_d;
  logic                  scrub_q;
  logic [ScrubWidth-1:0] scrub_ptr_d;
  logic [ScrubWidth-1:0] scrub_ptr_q;
  logic                  scrub_rd;

  assign scrub_d     = scrub_q && (scrub_ptr_q != ScrubWidth'(ScrubEntries - 1));
  assign scrub_ptr_d = scrub_q ? scrub_ptr_q + 1'b1 : scrub_ptr_q;
  assign scrub_rd    = scrub_q && (scrub_ptr_q == ScrubWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q     <= 1'b1;
      scrub_ptr_q <= '0;
    end else begin
      scrub_q     <= scrub_d;
      scrub_ptr_q <= scrub_ptr_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Look-aside table, indexed by job tag
  // -----------------------------------------------------------------------------------------------
  logic [JobTagWidth-1:0] tag_q   [TagDepth];  // first-block tags, head at entry 0
  logic [TagCntWidth-1:0] tag_cnt_d;
  logic [TagCntWidth-1:0] tag_cnt_q;
  logic                   la_take;
  logic                   la_push;
  logic                   la_next;             // a head exists after this cycle
  logic [JobTagWidth-1:0] la_next_tag;
  logic                   la_rd;
  logic                   la_purge_rd;
  logic [JobTagWidth-1:0] la_rd_addr;
  logic                   la_loaded_d;         // the read register holds the head's set
  logic                   la_loaded_q;
  logic [Jobs-1:0]        la_valid_d;          // entries holding a set not yet taken
  logic [Jobs-1:0]        la_valid_q;
  logic [Jobs-1:0]        la_dirty_d;          // taken entries whose data is not yet zeroed
  logic [Jobs-1:0]        la_dirty_q;
  logic                   la_zero;             // zero one dirty entry in this cycle
  logic [JobTagWidth-1:0] la_zero_sel;
  logic                   la_flush_d;          // a purge waits for the dirty entries' zeroing
  logic                   la_flush_q;
  logic                   la_clean;            // an entry holds no set and no old data
  logic [JobTagWidth-1:0] la_clean_sel;
  logic                   la_purge_d;          // a purge read is still owed
  logic                   la_purge_q;
  logic [SetCntWidth-1:0] la_sets_d;           // sets written and not yet taken
  logic [SetCntWidth-1:0] la_sets_q;
  logic                   la_wr;
  logic [JobTagWidth-1:0] la_wr_addr;
  jice_hpow_t             la_rd_data;

  // Writes are refused only while the tables are zeroed after reset and while a purge zeroes
  // the taken entries (at most Cfg.MaxJobs cycles after a zeroize or an install)
  assign hpow_ready_o = !scrub_q && !la_flush_q;
  assign la_push      = hpow_valid_i && hpow_ready_o;
  assign la_take      = gh_hpow_valid_o[StreamLookaside] && gh_hpow_ready_i[StreamLookaside];

  always_comb begin : p_la_next
    la_next     = 1'b0;
    la_next_tag = la_first_job_i;
    if (la_take) begin
      if (tag_cnt_q > TagCntWidth'(1)) begin
        la_next     = 1'b1;
        la_next_tag = tag_q[1];
      end else begin
        la_next = la_first_i;
      end
    end else if (tag_cnt_q != '0) begin
      la_next     = 1'b1;
      la_next_tag = tag_q[0];
    end else begin
      la_next = la_first_i;
    end
  end

  // Lazy zeroing: the lowest dirty entry in a cycle without a set to write. A push into a dirty
  // entry overwrites its old data, so its zeroing is dropped.
  always_comb begin : p_la_zero
    la_zero     = 1'b0;
    la_zero_sel = '0;
    for (int i = Jobs - 1; i >= 0; i--) begin
      if (la_dirty_q[i] && !la_push && !scrub_q) begin
        la_zero     = 1'b1;
        la_zero_sel = JobTagWidth'(i);
      end
    end
  end

  // The entry a purge re-reads: the lowest one that is zero and holds no set
  always_comb begin : p_la_clean
    la_clean     = 1'b0;
    la_clean_sel = '0;
    for (int i = Jobs - 1; i >= 0; i--) begin
      if (!la_valid_q[i] && !la_dirty_q[i]) begin
        la_clean     = 1'b1;
        la_clean_sel = JobTagWidth'(i);
      end
    end
  end

  // Entry state: a take clears the valid bit and marks the data dirty; a push sets the valid bit
  // and overwrites dirty data; scrubbing after reset leaves every entry zero and invalid
  always_comb begin : p_la_entries
    la_valid_d = la_valid_q;
    la_dirty_d = la_dirty_q;
    if (la_zero) begin
      la_dirty_d[la_zero_sel] = 1'b0;
    end
    if (la_take) begin
      la_valid_d[tag_q[0]] = 1'b0;
      la_dirty_d[tag_q[0]] = 1'b1;
    end
    if (la_push) begin
      la_valid_d[hpow_job_i] = 1'b1;
      la_dirty_d[hpow_job_i] = 1'b0;
    end
  end

  assign la_flush_d = (key_purge_i || la_flush_q) && (la_dirty_d != '0);

  // A read when the head changes; otherwise a purge re-reads a zero entry
  assign la_rd       = la_next && (la_take || !la_loaded_q);
  assign la_purge_rd = (key_purge_i || la_purge_q) && !la_next && la_clean &&
                       !(la_push && (hpow_job_i == la_clean_sel));
  assign la_rd_addr  = la_rd ? la_next_tag : la_clean_sel;
  assign la_loaded_d = la_next && (la_rd || la_loaded_q);
  assign la_purge_d  = (key_purge_i || la_purge_q) && !la_purge_rd && !la_next;
  assign la_wr       = la_push || la_zero || scrub_q;
  assign la_wr_addr  = scrub_q ? JobTagWidth'(scrub_ptr_q) : la_push ? hpow_job_i : la_zero_sel;

  always_comb begin : p_la_counts
    tag_cnt_d = tag_cnt_q;
    if (la_first_i && !la_take) begin
      tag_cnt_d = tag_cnt_q + 1'b1;
    end else if (la_take && !la_first_i) begin
      tag_cnt_d = tag_cnt_q - 1'b1;
    end
    la_sets_d = la_sets_q;
    if (la_push && !la_take) begin
      la_sets_d = la_sets_q + 1'b1;
    end else if (la_take && !la_push) begin
      la_sets_d = la_sets_q - 1'b1;
    end
  end

  // Tag FIFO: a shift register (narrow entries); the head leaves by a shift
  for (genvar i = 0; i < TagDepth; i++) begin : g_tag
    logic                   from_next;
    logic                   load;
    logic [JobTagWidth-1:0] tag_d;
    logic [TagCntWidth-1:0] slot;  // entry the arriving tag goes to
    assign slot = la_take ? (tag_cnt_q - 1'b1) : tag_cnt_q;
    if (i + 1 < TagDepth) begin : g_mid
      assign from_next = la_take && (TagCntWidth'(i + 1) < tag_cnt_q);
      assign tag_d     = from_next ? tag_q[i+1] : la_first_job_i;
    end else begin : g_end
      assign from_next = 1'b0;
      assign tag_d     = la_first_job_i;
    end
    assign load = from_next || (la_first_i && (slot == TagCntWidth'(i)));
    always_ff @(posedge clk_i) begin
      if (load) begin
        tag_q[i] <= tag_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_cnt_q   <= '0;
      la_loaded_q <= 1'b0;
      la_valid_q  <= '0;
      la_dirty_q  <= '0;
      la_flush_q  <= 1'b0;
      la_purge_q  <= 1'b0;
      la_sets_q   <= '0;
    end else begin
      tag_cnt_q   <= tag_cnt_d;
      la_loaded_q <= la_loaded_d;
      la_valid_q  <= la_valid_d;
      la_dirty_q  <= la_dirty_d;
      la_flush_q  <= la_flush_d;
      la_purge_q  <= la_purge_d;
      la_sets_q   <= la_sets_d;
    end
  end

  jice_ram_2p #(
    .Depth(Jobs),
    .Width(HpowBits)
  ) u_la_table (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (la_wr),
    .wr_addr_i(la_wr_addr),
    .wr_data_i(la_push ? HpowBits'(hpow_i) : '0),
    .rd_en_i  (la_rd || la_purge_rd || scrub_rd),
    .rd_addr_i(scrub_rd ? '0 : la_rd_addr),
    .rd_data_o(la_rd_data)
  );

  assign gh_hpow_valid_o[StreamLookaside] = la_loaded_q;
  assign gh_hpow_o[StreamLookaside]       = la_rd_data;

  // -----------------------------------------------------------------------------------------------
  // Inline ring, in frame order
  // -----------------------------------------------------------------------------------------------
  logic [InlPtrWidth-1:0] inl_wr_ptr_d;
  logic [InlPtrWidth-1:0] inl_wr_ptr_q;
  logic [InlPtrWidth-1:0] inl_rd_ptr_q;
  logic [InlPtrWidth-1:0] inl_rd_ptr_d;
  logic [InlCntWidth-1:0] inl_cnt_d;   // sets written in earlier cycles and not yet taken
  logic [InlCntWidth-1:0] inl_cnt_q;
  logic                   inl_push;
  logic                   inl_take;
  logic                   inl_next;
  logic                   inl_rd;
  logic                   inl_purge_rd;
  logic [InlPtrWidth-1:0] inl_rd_addr;
  logic                   inl_loaded_d;
  logic                   inl_loaded_q;
  logic [InlSlots-1:0]    inl_clr_d;     // taken entries still to be zeroed
  logic [InlSlots-1:0]    inl_clr_q;
  logic                   inl_clr;       // zero one of them in this cycle
  logic [InlPtrWidth-1:0] inl_clr_sel;
  logic [InlPtrWidth-1:0] inl_clr_ptr_d;  // the last taken entry
  logic [InlPtrWidth-1:0] inl_clr_ptr_q;
  logic                   inl_used_d;
  logic                   inl_used_q;
  logic                   inl_purge_d;
  logic                   inl_purge_q;
  logic                   inl_scrub_wr;  // zeroing after reset reaches an entry of the ring
  jice_hpow_t             inl_rd_data;

  function automatic logic [InlPtrWidth-1:0] ring_after(logic [InlPtrWidth-1:0] ptr);
    return (ptr == InlPtrWidth'(InlSlots - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign inl_hpow_ready_o = (inl_cnt_q != InlCntWidth'(InlSlots)) && !scrub_q;
  assign inl_push         = inl_hpow_valid_i && inl_hpow_ready_o;
  assign inl_take         = gh_hpow_valid_o[StreamInline] && gh_hpow_ready_i[StreamInline];
  assign inl_rd_ptr_d     = inl_take ? ring_after(inl_rd_ptr_q) : inl_rd_ptr_q;
  // Only entries written in earlier cycles are read (inl_cnt_q counts them)
  assign inl_next         = inl_take ? (inl_cnt_q > InlCntWidth'(1)) : (inl_cnt_q != '0);
  assign inl_rd           = inl_next && (inl_take || !inl_loaded_q);
  assign inl_purge_rd     = (key_purge_i || inl_purge_q) && !inl_next && inl_used_q &&
                            !inl_clr_q[inl_clr_ptr_q] && !(inl_push &&
                                                           (inl_wr_ptr_q == inl_clr_ptr_q));
  assign inl_rd_addr      = inl_rd ? inl_rd_ptr_d : inl_clr_ptr_q;
  assign inl_loaded_d     = inl_next && (inl_rd || inl_loaded_q);
  assign inl_purge_d      = (key_purge_i || inl_purge_q) && !inl_purge_rd && !inl_next;
  assign inl_wr_ptr_d     = inl_push ? ring_after(inl_wr_ptr_q) : inl_wr_ptr_q;
  assign inl_clr_ptr_d    = inl_take ? inl_rd_ptr_q : inl_clr_ptr_q;
  assign inl_used_d       = inl_used_q || inl_take;
  assign inl_scrub_wr     = scrub_q && (32'(scrub_ptr_q) < InlSlots);

  // Zeroing of taken entries: one per cycle without a push, the lowest slot first; a push into a
  // slot still to be zeroed replaces its old set and drops the zeroing
  always_comb begin : p_inl_clear
    inl_clr     = 1'b0;
    inl_clr_sel = '0;
    for (int i = InlSlots - 1; i >= 0; i--) begin
      if (inl_clr_q[i] && !inl_push) begin
        inl_clr     = 1'b1;
        inl_clr_sel = InlPtrWidth'(i);
      end
    end
    for (int unsigned i = 0; i < InlSlots; i++) begin
      inl_clr_d[i] = inl_clr_q[i];
      if (inl_clr && (inl_clr_sel == InlPtrWidth'(i))) begin
        inl_clr_d[i] = 1'b0;
      end
      if (inl_push && (inl_wr_ptr_q == InlPtrWidth'(i))) begin
        inl_clr_d[i] = 1'b0;
      end
      if (inl_take && (inl_rd_ptr_q == InlPtrWidth'(i))) begin
        inl_clr_d[i] = 1'b1;
      end
    end
  end

  always_comb begin : p_inl_count
    inl_cnt_d = inl_cnt_q;
    if (inl_push && !inl_take) begin
      inl_cnt_d = inl_cnt_q + 1'b1;
    end else if (inl_take && !inl_push) begin
      inl_cnt_d = inl_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inl_wr_ptr_q <= '0;
      inl_rd_ptr_q <= '0;
      inl_cnt_q    <= '0;
      inl_loaded_q <= 1'b0;
      inl_clr_q    <= '0;
      inl_clr_ptr_q <= '0;
      inl_used_q   <= 1'b0;
      inl_purge_q  <= 1'b0;
    end else begin
      inl_wr_ptr_q <= inl_wr_ptr_d;
      inl_rd_ptr_q <= inl_rd_ptr_d;
      inl_cnt_q    <= inl_cnt_d;
      inl_loaded_q <= inl_loaded_d;
      inl_clr_q    <= inl_clr_d;
      inl_clr_ptr_q <= inl_clr_ptr_d;
      inl_used_q   <= inl_used_d;
      inl_purge_q  <= inl_purge_d;
    end
  end

  jice_ram_2p #(
    .Depth(InlSlots),
    .Width(HpowBits)
  ) u_inl_table (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (inl_push || inl_clr || inl_scrub_wr),
    .wr_addr_i(inl_scrub_wr ? InlPtrWidth'(scrub_ptr_q) : inl_push ? inl_wr_ptr_q : inl_clr_sel),
    .wr_data_i(inl_push ? HpowBits'(inl_hpow_i) : '0),
    .rd_en_i  (inl_rd || inl_purge_rd || scrub_rd),
    .rd_addr_i(scrub_rd ? '0 : inl_rd_addr),
    .rd_data_o(inl_rd_data)
  );

  assign gh_hpow_valid_o[StreamInline] = inl_loaded_q;
  assign gh_hpow_o[StreamInline]       = inl_rd_data;

  assign idle_o = (la_sets_q == '0) && (inl_cnt_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  `JICE_ASSERT(HpowStable_A, hpow_valid_i && !hpow_ready_o |=> hpow_valid_i && $stable
                             ({hpow_job_i, hpow_i}))
  `JICE_ASSERT(InlHpowStable_A,
               inl_hpow_valid_i && !inl_hpow_ready_o |=> inl_hpow_valid_i && $stable(inl_hpow_i))
  // The tag FIFO never overflows: first blocks wait only in the pending FIFO and the look-ahead
  `JICE_ASSERT(TagRoom_A, la_first_i && !la_take |-> (tag_cnt_q != TagCntWidth'(TagDepth)))
  `JICE_ASSERT(InlTakeLoaded_A, inl_take |-> (inl_cnt_q != '0))
  // No first block arrives, and no set is read or zeroed, while the tables are zeroed after reset
  `JICE_ASSERT(ScrubAlone_A, scrub_q |-> !la_first_i && !la_rd && !inl_rd && !la_zero && !inl_clr)
  // A set is never written into the slot being read, nor zeroed while live
  `JICE_ASSERT(InlClearDead_A, inl_clr |-> !(inl_next && (inl_clr_sel == inl_rd_ptr_d)))
  // Entry life, per job tag: written once while free, taken once after its first block left the
  // AES. A first block whose tag holds no set, or a set written over a live one, is an error of
  // the sender's job-tag use.
  logic [Jobs-1:0] arrived_d;
  logic [Jobs-1:0] arrived_q;

  // A take clears its entry first; a first block of the same cycle sets it again
  always_comb begin : p_entry_life
    arrived_d = arrived_q;
    if (la_take) begin
      arrived_d[tag_q[0]] = 1'b0;
    end
    if (la_first_i) begin
      arrived_d[la_first_job_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived_d;
    end
  end

  `JICE_ASSERT(SetFree_A, la_push |-> !la_valid_q[hpow_job_i])
  `JICE_ASSERT(SetBeforeFirst_A, la_first_i |-> la_valid_q[la_first_job_i])
  `JICE_ASSERT(OneFirstPerSet_A, la_first_i |-> !arrived_q[la_first_job_i])
  `JICE_ASSERT(TakeLive_A, la_take |-> la_valid_q[tag_q[0]] && arrived_q[tag_q[0]])
  // Stale data is never read: the head read finds a valid entry, a purge read a zeroed one
  `JICE_ASSERT(ReadValid_A, la_rd |-> la_valid_q[la_rd_addr])
  `JICE_ASSERT(PurgeReadZero_A,
               la_purge_rd && !la_rd |-> !la_valid_q[la_rd_addr] && !la_dirty_q[la_rd_addr])
  // A purge ends with the taken entries zeroed
  `JICE_ASSERT(FlushZeroes_A, la_flush_q && !la_push |-> la_zero)
  `JICE_ASSERT(ValidNotDirty_A, (la_valid_q & la_dirty_q) == '0)
  // Lazy zeroing never refuses a write outside the purge and the zeroing after reset
  `JICE_ASSERT(NoZeroRefusal_A, hpow_valid_i && !hpow_ready_o |-> scrub_q || la_flush_q)
`endif

endmodule : jice_gcm_hpow
