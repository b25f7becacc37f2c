// Formal wrapper of jice_cmac_chain (body-controller configuration, Slots = 2, a pool of 8
// blocks unless the proof sets PoolBlocks) for SymbiYosys through the read_slang frontend: the
// in-flight bookkeeping of the chaining unit.
//
// JICE_FV_COUNT undefined: the request properties (cmac_chain_slot.sby); defined: with
// JICE_FV_MAC the MAC property (cmac_chain_mac.sby), else the block count
// (cmac_chain_count.sby). JICE_FV_LEMMAS adds the inductive lemmas that the three proofs share.
// Every input is free. Assumptions: reset in the first cycle only (no reset under traffic is
// proved); CMAC items only; a first block names a job tag with no message in progress, a later
// block one whose message is open; the AES returns only a slot that has a block in the AES, with
// the last flag it was issued with (a record per slot, set by each AES request taken), at any
// time (the iterative AES's varying latency). Assertions, one expression each (a register of
// the last cycle instead of |=>): a request names a slot below Slots with no block in the AES; a
// refused request is held; a MAC ends a complete message in progress; the blocks taken and not
// yet requested fit the pool and stage I. As concurrent SVA in Verilator (dv/unit/cmac*):
// AesStable_A, RetInFlight_A, MacLive_A, InFlightCount_A, PendRange_A of jice_cmac_chain.
// The claims are not inductive through the ports: the lemmas, asserted and proved with them,
// read the unit's registers by hierarchical name (lists, pool, allocation, stage R, stage I).
`include "jice_cfg_types.svh"
module jice_cmac_chain_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_cmac_pkg::*;
#(
  parameter int unsigned Slots = 2,
  parameter int unsigned PoolBlocks = 8,
  // the AES's fixed latency of JICE_FV_FIXED (the unit's fast path), 0 otherwise
  parameter int unsigned AesFixedLatency = 0,
  localparam jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg),
  localparam int unsigned NumJobs = 2 ** JobTagWidth,
  localparam int unsigned SlotWidth = $clog2(Slots)
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            in_valid_i,
  input jice_item_t      in_item_i,
  input jice_aes_op_t    in_aes_op_i,
  input logic            aes_ready_i,
  input logic            ret_valid_i,
  input jice_cmac_meta_t ret_meta_i,
  input logic [127:0]    ret_block_i
);

  logic                   in_ready;
  logic                   aes_valid;
  jice_aes_op_t           aes_op;
  jice_cmac_meta_t        aes_meta;
  logic                   mac_valid;
  logic [JobTagWidth-1:0] mac_job;
  logic [127:0]           mac;
  logic                   busy;

  jice_cmac_chain #(
    .Cfg            (Cfg),
    .Slots          (Slots),
    .PoolBlocks     (PoolBlocks),
    .AesFixedLatency(AesFixedLatency)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_item_i  (in_item_i),
    .in_aes_op_i(in_aes_op_i),
    .aes_valid_o(aes_valid),
    .aes_ready_i(aes_ready_i),
    .aes_op_o   (aes_op),
    .aes_meta_o (aes_meta),
    .ret_valid_i(ret_valid_i),
    .ret_meta_i (ret_meta_i),
    .ret_block_i(ret_block_i),
    .mac_valid_o(mac_valid),
    .mac_job_o  (mac_job),
    .mac_o      (mac),
    .busy_o     (busy)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{aes_op, mac, busy};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Environment: messages by job tag, blocks in the AES by slot
  // ---------------------------------------------------------------------------------------------
  logic                in_take;
  logic                aes_take;
  logic                ret_slot_ok;
  logic [NumJobs-1:0]  live_q;       // first block in, MAC not yet
  logic [NumJobs-1:0]  open_q;       // first block in, last block not yet
  logic [Slots-1:0]    issued_q;     // a block of the slot is in the AES
  logic [Slots-1:0]    issued_last_q;
  logic [7:0]          blocks_q;     // blocks taken minus AES requests taken

  assign in_take     = in_valid_i && in_ready;
  assign aes_take    = aes_valid && aes_ready_i;
  assign ret_slot_ok = (32'(ret_meta_i.slot) < Slots) &&
                       issued_q[SlotWidth'(ret_meta_i.slot)] &&
                       (issued_last_q[SlotWidth'(ret_meta_i.slot)] == ret_meta_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      open_q        <= '0;
      issued_q      <= '0;
      issued_last_q <= '0;
      blocks_q      <= '0;
    end else begin
      if (mac_valid) live_q[mac_job] <= 1'b0;
      if (in_take && in_item_i.hash_first) begin
        live_q[in_item_i.job] <= 1'b1;
        open_q[in_item_i.job] <= !in_item_i.hash_last;
      end else if (in_take && in_item_i.hash_last) begin
        open_q[in_item_i.job] <= 1'b0;
      end
      if (ret_valid_i) issued_q[SlotWidth'(ret_meta_i.slot)] <= 1'b0;
      if (aes_take) begin
        issued_q[SlotWidth'(aes_meta.slot)]      <= 1'b1;
        issued_last_q[SlotWidth'(aes_meta.slot)] <= aes_meta.last;
      end
      blocks_q <= blocks_q + 8'(in_take) - 8'(aes_take);
    end
  end

`ifdef JICE_FV_FIXED
  // Fixed latency: the requests taken, by the cycles since; the last stage returns now
  localparam int unsigned Lat = AesFixedLatency;
  logic [Lat-1:0]       pipe_valid_q;
  logic [Lat-1:0]       pipe_last_q;
  logic [SlotWidth-1:0] pipe_slot_q[Lat];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= Lat'({pipe_valid_q, aes_take});
    end
  end
  always_ff @(posedge clk_i) begin
    pipe_last_q    <= Lat'({pipe_last_q, aes_meta.last});
    pipe_slot_q[0] <= SlotWidth'(aes_meta.slot);
    for (int unsigned k = 1; k < Lat; k++) begin
      pipe_slot_q[k] <= pipe_slot_q[k-1];
    end
  end
`endif

  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic            aes_wait_q;
  jice_cmac_meta_t aes_meta_q;
  always_ff @(posedge clk_i) begin
    aes_wait_q <= rst_ni && aes_valid && !aes_ready_i;
    aes_meta_q <= aes_meta;
  end

  // Lemma terms, read from the chaining unit's registers: blocks pending in the slots' lists,
  // pool entries not yet handed out since reset
  logic [7:0] pend_sum;
  logic [7:0] init_held;
  always_comb begin : p_pend_sum
    pend_sum = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      pend_sum = pend_sum + 8'(u_dut.cnt_q[s]);
    end
  end
  assign init_held = u_dut.init_left_q ? 8'(PoolBlocks) - 8'(u_dut.init_idx_q) : 8'd0;

`ifdef JICE_FV_LEMMAS
  // Lemmas of the three proofs. A ghost record per pool entry (pending in a slot's list, the
  // slot, the position in the list) follows the unit's takes and picks; the lemmas tie it to
  // the unit's lists (head, tail, count, links), to the free FIFO and to the slots' jobs, and
  // state where a message's last block can be: pending, in stage I or in the AES
  localparam int unsigned PoolAddrWidth = $clog2(PoolBlocks);
  typedef logic [PoolAddrWidth-1:0] entry_t;
  typedef logic [SlotWidth-1:0] slot_t;

  logic   [PoolBlocks-1:0] g_pend_q;              // the entry holds a pending block
  slot_t                   g_own_q [PoolBlocks];  // its slot
  logic   [7:0]            g_rank_q[PoolBlocks];  // its position in the slot's list (0: head)
  entry_t                  pick_entry;

  assign pick_entry = u_dut.head_q[u_dut.pick_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_pend_q <= '0;
      g_own_q  <= '{default: '0};
      g_rank_q <= '{default: '0};
    end else begin
      for (int unsigned e = 0; e < PoolBlocks; e++) begin
        if (u_dut.pick && g_pend_q[e] && (g_own_q[e] == u_dut.pick_slot)) begin
          if (entry_t'(e) == pick_entry) g_pend_q[e] <= 1'b0;
          else g_rank_q[e] <= g_rank_q[e] - 8'd1;
        end
        if (u_dut.in_take && (entry_t'(e) == u_dut.alloc_idx)) begin
          g_pend_q[e] <= 1'b1;
          g_own_q[e]  <= u_dut.in_slot;
          g_rank_q[e] <= 8'(u_dut.cnt_q[u_dut.in_slot]) -
                         8'(u_dut.pick && (u_dut.pick_slot == u_dut.in_slot));
        end
      end
    end
  end

  // The last bit of an entry's block (bit 128 of the block RAM word, in the unit's third slice
  // of 43 bits), the free FIFO's window
  localparam int unsigned SliceBits = 43;
  localparam int unsigned LastSlice = 128 / SliceBits;
  localparam int unsigned LastBit = 128 % SliceBits;
  logic [PoolBlocks-1:0] blk_last;
  logic [PoolBlocks-1:0] fifo_used;   // FIFO position p holds a free entry
  entry_t                fifo_entry[PoolBlocks];
  entry_t                fifo_rd_ptr;
  entry_t                fifo_wr_ptr;
  for (genvar e = 0; e < PoolBlocks; e++) begin : g_entry
    assign blk_last[e]   = u_dut.g_blk_slice[LastSlice].u_blk_ram.g_flops.mem[e][LastBit];
    assign fifo_entry[e] = u_dut.u_free_fifo.g_flops.u_fifo.mem[e];
    assign fifo_used[e]  = ((e + PoolBlocks - 32'(fifo_rd_ptr)) % PoolBlocks) <
                           32'(u_dut.free_count);
  end
  // An entry's link: the one written in this cycle (the unit writes a link a cycle after the
  // append), else the link RAM's
  entry_t link_of[PoolBlocks];
  for (genvar e = 0; e < PoolBlocks; e++) begin : g_link
    assign link_of[e] = (u_dut.lw_valid_q && (u_dut.lw_addr_q == entry_t'(e))) ? u_dut.lw_data_q :
                        u_dut.u_link_ram.g_flops.mem[e];
  end
  assign fifo_rd_ptr = u_dut.u_free_fifo.g_flops.u_fifo.rd_ptr_q;
  assign fifo_wr_ptr = u_dut.u_free_fifo.g_flops.u_fifo.wr_ptr_q;

  // Lemma families, each the AND over entries, positions and slots
  logic rank_ok;     // a pending entry's position is below its slot's count, positions unique
  logic count_ok;    // a slot's pending entries number its count
  logic ends_ok;     // head and tail of a slot with blocks are its first and last entries
  logic link_ok;     // a pending entry other than the last links to the next one
  logic free_ok;     // entries not handed out, entries in the free FIFO and the entry in the
                     // allocation register are not pending, each is in one of these places at
                     // most once, and the register's copies agree
  logic flight_ok;   // stage I and the AES hold at most one block per slot, of a busy slot
  logic job_ok;      // a busy slot's job is live and maps to it; a live job's slot holds it
  logic last_ok;     // a last block belongs to a busy slot whose message is complete, and
                     // nothing follows it
  logic pick_ok;     // stage R's slot is ready and its address registers hold the slot's head
  always_comb begin : p_lemmas
    logic [7:0] n;
    logic       has_last;
    logic       later;
    rank_ok   = 1'b1;
    count_ok  = 1'b1;
    ends_ok   = 1'b1;
    link_ok   = 1'b1;
    free_ok   = 1'b1;
    flight_ok = 1'b1;
    job_ok    = 1'b1;
    last_ok   = 1'b1;
    pick_ok   = 1'b1;
    for (int unsigned e = 0; e < PoolBlocks; e++) begin
      if (g_pend_q[e]) begin
        rank_ok &= g_rank_q[e] < 8'(u_dut.cnt_q[g_own_q[e]]);
        for (int unsigned f = 0; f < PoolBlocks; f++) begin
          if ((f != e) && g_pend_q[f] && (g_own_q[f] == g_own_q[e])) begin
            rank_ok &= g_rank_q[f] != g_rank_q[e];
          end
        end
        if (g_rank_q[e] + 8'd1 < 8'(u_dut.cnt_q[g_own_q[e]])) begin
          link_ok &= g_pend_q[link_of[e]] && (g_own_q[link_of[e]] == g_own_q[e]) &&
                     (g_rank_q[link_of[e]] == g_rank_q[e] + 8'd1);
        end
        // a pending last block is its slot's last entry
        if (blk_last[e]) begin
          last_ok &= g_rank_q[e] + 8'd1 == 8'(u_dut.cnt_q[g_own_q[e]]);
        end
      end
      if (e == 0) begin
        free_ok &= 32'(fifo_wr_ptr) == (32'(fifo_rd_ptr) + 32'(u_dut.free_count)) % PoolBlocks;
      end
      if (u_dut.init_left_q && (entry_t'(e) >= u_dut.init_idx_q)) begin
        free_ok &= !g_pend_q[e];
      end
      if (fifo_used[e]) begin
        free_ok &= !g_pend_q[fifo_entry[e]];
        free_ok &= !(u_dut.init_left_q && (fifo_entry[e] >= u_dut.init_idx_q));
        free_ok &= !(u_dut.alloc_valid_q && (fifo_entry[e] == u_dut.alloc_idx));
        for (int unsigned f = 0; f < PoolBlocks; f++) begin
          if ((f != e) && fifo_used[f]) free_ok &= fifo_entry[f] != fifo_entry[e];
        end
      end
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      n = '0;
      has_last = 1'b0;
      for (int unsigned e = 0; e < PoolBlocks; e++) begin
        if (g_pend_q[e] && (g_own_q[e] == slot_t'(s))) begin
          n = n + 8'd1;
          has_last |= blk_last[e];
        end
      end
      count_ok &= n == 8'(u_dut.cnt_q[s]);
      if (u_dut.cnt_q[s] != '0) begin
        ends_ok &= g_pend_q[u_dut.tail_q[s]] && (g_own_q[u_dut.tail_q[s]] == slot_t'(s)) &&
                   (g_rank_q[u_dut.tail_q[s]] + 8'd1 == 8'(u_dut.cnt_q[s]));
        if (u_dut.head_upd_q && (u_dut.head_upd_slot_q == slot_t'(s))) begin
          ends_ok &= g_pend_q[u_dut.link_rd_data] &&
                     (g_own_q[u_dut.link_rd_data] == slot_t'(s)) &&
                     (g_rank_q[u_dut.link_rd_data] == 8'd0);
        end else begin
          ends_ok &= g_pend_q[u_dut.head_q[s]] && (g_own_q[u_dut.head_q[s]] == slot_t'(s)) &&
                     (g_rank_q[u_dut.head_q[s]] == 8'd0);
        end
      end
      // blocks in flight: stage I, then the AES (the wrapper's record); the head is reloaded
      // while the slot's block is in stage I
      if (u_dut.i_valid_q && (u_dut.i_slot_q == slot_t'(s))) begin
        flight_ok &= u_dut.fly_q[s] && !issued_q[s];
        has_last |= u_dut.blk_rd_data.last;
        later = u_dut.blk_rd_data.last;
      end else begin
        later = 1'b0;
      end
      if (issued_q[s]) begin
        flight_ok &= u_dut.fly_q[s];
        has_last |= issued_last_q[s];
        later |= issued_last_q[s];
      end
      if (u_dut.fly_q[s]) begin
        flight_ok &= issued_q[s] || (u_dut.i_valid_q && (u_dut.i_slot_q == slot_t'(s)));
      end
      if (u_dut.head_upd_q && (u_dut.head_upd_slot_q == slot_t'(s))) begin
        flight_ok &= u_dut.i_valid_q && (u_dut.i_slot_q == slot_t'(s));
      end
      if (!u_dut.busy_q[s]) begin
        flight_ok &= !u_dut.fly_q[s] && (u_dut.cnt_q[s] == '0);
      end
      // a busy slot outside its zeroing cycle
      if (u_dut.busy_q[s] && !(u_dut.scrub_q && (u_dut.scrub_slot_q == slot_t'(s)))) begin
        job_ok &= live_q[u_dut.job_q[s]] && (u_dut.map_q[u_dut.job_q[s]] == slot_t'(s));
        if (has_last) last_ok &= !open_q[u_dut.job_q[s]];
      end else begin
        last_ok &= !has_last;
      end
      // a last block in stage I or the AES is the slot's last block
      if (later) last_ok &= u_dut.cnt_q[s] == '0;
    end
    for (int unsigned j = 0; j < NumJobs; j++) begin
      if (live_q[j]) begin
        job_ok &= u_dut.busy_q[u_dut.map_q[j]] && (u_dut.job_q[u_dut.map_q[j]] == j) &&
                  !(u_dut.scrub_q && (u_dut.scrub_slot_q == u_dut.map_q[j]));
      end
      if (open_q[j]) job_ok &= live_q[j];
    end
    if (u_dut.scrub_q) begin
      job_ok &= u_dut.busy_q[u_dut.scrub_slot_q] && !u_dut.fly_q[u_dut.scrub_slot_q] &&
                (u_dut.cnt_q[u_dut.scrub_slot_q] == '0);
    end
    if (u_dut.alloc_valid_q) begin
      free_ok &= !g_pend_q[u_dut.alloc_idx];
      free_ok &= !(u_dut.init_left_q && (u_dut.alloc_idx >= u_dut.init_idx_q));
      for (int unsigned b = 0; b < 3; b++) begin
        free_ok &= u_dut.blk_wr_addr[b] == u_dut.alloc_idx;
      end
    end
`ifdef JICE_FV_FIXED
    // the AES's pipeline: a slot's block in it once, as the unit's delay line names it (blocks
    // that are not a message's last)
    for (int unsigned k = 0; k < Lat; k++) begin
      if (pipe_valid_q[k]) begin
        pick_ok &= issued_q[pipe_slot_q[k]] && (issued_last_q[pipe_slot_q[k]] == pipe_last_q[k]);
        for (int unsigned m = 0; m < Lat; m++) begin
          if ((m != k) && pipe_valid_q[m]) pick_ok &= pipe_slot_q[m] != pipe_slot_q[k];
        end
      end
      if (k + 1 < Lat) begin
        pick_ok &= u_dut.g_lead.lead_valid_q[k] == (pipe_valid_q[k] && !pipe_last_q[k]);
        if (pipe_valid_q[k] && !pipe_last_q[k]) begin
          pick_ok &= u_dut.g_lead.lead_slot_q[k] == pipe_slot_q[k];
        end
      end
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      if (issued_q[s]) begin
        n = '0;
        for (int unsigned k = 0; k < Lat; k++) begin
          if (pipe_valid_q[k] && (pipe_slot_q[k] == slot_t'(s))) n = n + 8'd1;
        end
        pick_ok &= n == 8'd1;
      end
    end
    // stage R's continuing slot is the one whose block returns now, with a pending block
    if (u_dut.r_cont_q) begin
      pick_ok &= u_dut.r_valid_q && pipe_valid_q[Lat-1] && !pipe_last_q[Lat-1] &&
                 (pipe_slot_q[Lat-1] == u_dut.r_slot_q) && u_dut.busy_q[u_dut.r_slot_q] &&
                 (u_dut.cnt_q[u_dut.r_slot_q] != '0);
    end
`endif
    if (u_dut.r_valid_q) begin
`ifdef JICE_FV_FIXED
      if (!u_dut.r_cont_q) pick_ok &= u_dut.ready_vec[u_dut.r_slot_q];
`else
      pick_ok &= u_dut.ready_vec[u_dut.r_slot_q];
`endif
      pick_ok &= !(u_dut.head_upd_q && (u_dut.head_upd_slot_q == u_dut.r_slot_q)) &&
                 (u_dut.r_head_link_q == u_dut.head_q[u_dut.r_slot_q]) &&
                 (u_dut.r_head_free_q == u_dut.head_q[u_dut.r_slot_q]);
      for (int unsigned b = 0; b < 3; b++) begin
        pick_ok &= u_dut.r_head_blk_q[b] == u_dut.head_q[u_dut.r_slot_q];
      end
    end
  end
`endif


  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end else begin
      ResetOnce_M : assume (rst_ni);
    end
    if (rst_ni) begin
      InKind_M : assume (!in_valid_i || in_item_i.kind == ITEM_CMAC);
      InFirst_M : assume (!in_valid_i || !in_item_i.hash_first || !live_q[in_item_i.job]);
      InLater_M : assume (!in_valid_i || in_item_i.hash_first || open_q[in_item_i.job]);
      RetSlot_M : assume (!ret_valid_i || ret_slot_ok);
`ifdef JICE_FV_FIXED
      // The AES returns each request a fixed number of cycles after it was taken
      RetFixed_M : assume ((ret_valid_i == pipe_valid_q[Lat-1]) &&
                           (!ret_valid_i || ((SlotWidth'(ret_meta_i.slot) == pipe_slot_q[Lat-1]) &&
                                             (ret_meta_i.last == pipe_last_q[Lat-1]))));
`endif
`ifdef JICE_FV_LEMMAS
      // Lemmas (inductive form, above): every pool entry is pending, in the free FIFO, in the
      // allocation register or not yet handed out; the lists, the pool, the jobs, the blocks in
      // flight and stage R as the ghost record describes them
      PoolEntries_A : assert (pend_sum + 8'(u_dut.free_count) + init_held +
                              8'(u_dut.alloc_valid_q) == 8'(PoolBlocks));
      Rank_A : assert (rank_ok);
      Count_A : assert (count_ok);
      Ends_A : assert (ends_ok);
      Link_A : assert (link_ok);
      Free_A : assert (free_ok);
      Flight_A : assert (flight_ok);
      Job_A : assert (job_ok);
      Last_A : assert (last_ok);
      Pick_A : assert (pick_ok);
`endif
`ifdef JICE_FV_FIXED
      // The fixed latency (cmac_chain_fixed.sby): all the claims below at once
      AesSlot_A : assert (!aes_valid || ((32'(aes_meta.slot) < Slots) &&
                                         !issued_q[SlotWidth'(aes_meta.slot)]));
      AesHold_A : assert (!aes_wait_q || (aes_valid && aes_meta == aes_meta_q));
      MacLive_A : assert (!mac_valid || (live_q[mac_job] && !open_q[mac_job]));
      Blocks_A : assert (blocks_q <= 8'(PoolBlocks + 1));
      BlocksPending_A : assert (blocks_q == pend_sum + 8'(u_dut.i_valid_q));
`elsif JICE_FV_MAC
      // A MAC ends a complete message in progress
      MacLive_A : assert (!mac_valid || (live_q[mac_job] && !open_q[mac_job]));
`elsif JICE_FV_COUNT
      // The blocks taken and not yet in the AES fit the regions and stage I: no block is
      // lost from the count and none is issued twice
      Blocks_A : assert (blocks_q <= 8'(PoolBlocks + 1));
      // Lemma (inductive form): those blocks are the slots' pending counts and stage I
      BlocksPending_A : assert (blocks_q == pend_sum + 8'(u_dut.i_valid_q));
`else
      // One block in flight per slot, slot in range
      AesSlot_A : assert (!aes_valid || ((32'(aes_meta.slot) < Slots) &&
                                         !issued_q[SlotWidth'(aes_meta.slot)]));
      // A refused request is held (meta; the operands come from RAM read registers)
      AesHold_A : assert (!aes_wait_q || (aes_valid && aes_meta == aes_meta_q));
`endif
`ifdef JICE_FV_COVER
      // Non-vacuity (cmac_chain_cover.sby, cmac_chain_fixed_cover.sby): a MAC; both slots with
      // pending blocks; a pick of the continuing slot (fixed latency: also in the cycle its block
      // leaves the AES, with a successor to read); every pool entry pending and a block refused
      // for want of one; an entry reused; a link read in the cycle the link is written; an
      // entry freed by a pick handed out past the empty free FIFO while a block waits
      MacOut_C : cover (mac_valid);
      TwoSlots_C : cover ((u_dut.cnt_q[0] != '0) && (u_dut.cnt_q[1] != '0));
      ContPick_C : cover (u_dut.pick && u_dut.r_cont_q);
`ifdef JICE_FV_FIXED
      FastPick_C : cover (u_dut.pick_fast && (u_dut.cnt_q[u_dut.r_slot_q] >= 2));
`endif
      PoolFull_C : cover (!u_dut.init_left_q && (u_dut.free_count == '0) &&
                          !u_dut.alloc_valid_q && in_valid_i && !in_ready);
      Reuse_C : cover (u_dut.free_pop);
      LinkByp_C : cover (u_dut.link_rd && u_dut.link_byp);
      AllocByp_C : cover (u_dut.alloc_byp && in_valid_i);
`endif
    end
  end
  // verilog_format: on

endmodule : jice_cmac_chain_fv
