// AES-CMAC chaining unit: keeps up to Slots messages in flight and feeds the AES with their
// blocks, C_i = E(K, C_(i-1) XOR M_i), C_0 = 0 (NIST SP 800-38B, section 6.2; the formatter has
// already applied the subkey to the last block).
//
// Input: ITEM_CMAC blocks with the job's key. A hash_first block takes the lowest free slot (key
// RAM row, job-tag table); a later block finds its slot by job tag. Every block takes an entry of
// the block pool (PoolBlocks entries shared by the slots, a linked list per slot: head, tail and
// count registers, a link RAM). Stage P chooses from the next state, a cycle ahead, the slot that
// stage R picks: the slot whose block leaves the AES in R's cycle (unrolled AES: a delay line of
// the chained slots over its fixed latency) or, iterative AES, in P's cycle, when it has a pending
// block; else a ready slot in round robin. Its head entry is loaded into one register per pool
// RAM, their read address. Stage R reads key, head block and chain value and frees the head entry;
// stage I requests the AES (chain XOR block, meta: slot and last). An AES return of a middle block
// writes the chain RAM, of a last block gives the MAC with the job tag and zeroes the slot's key
// row in the next cycle, which frees the slot.
// Latency: first block taken at t -> AES input t + 2; the next block enters the AES one cycle
// after its previous block leaves the unrolled AES (LA + 1 per block; MAC at t + 1 + n (LA + 1)
// for n blocks), at the earliest two cycles after it leaves the iterative AES.
// Handshakes: valid/ready on the blocks (in_ready_o from registers and the item's hash_first) and
// on the AES request (held while not taken); the AES return and the MAC are pulses.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_cmac_chain
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;
  import jice_cmac_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  // messages in flight and pending blocks (the formal proof sets small counts)
  parameter int unsigned Slots = jice_cmac_slots(Cfg),
  parameter int unsigned PoolBlocks = jice_cmac_pool_blocks(Cfg),
  // cycles from an AES request taken to its return when they are fixed (unrolled AES), 0 when
  // they vary (iterative AES)
  parameter int unsigned AesFixedLatency = Cfg.AesUnrolled ?
                                           jice_aes_latency(1'b1, Cfg.AesKeySizes) : 0,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   test_en_i,     // forces the clock gates open
  // CMAC message blocks (ITEM_CMAC items) with the job's key
  input  logic                   in_valid_i,
  output logic                   in_ready_o,
  input  jice_item_t             in_item_i,
  input  jice_aes_op_t           in_aes_op_i,
  // AES request of the next chained block
  output logic                   aes_valid_o,
  input  logic                   aes_ready_i,
  output jice_aes_op_t           aes_op_o,
  output jice_cmac_meta_t        aes_meta_o,
  // AES output of a chained block
  input  logic                   ret_valid_i,
  input  jice_cmac_meta_t        ret_meta_i,
  input  logic [127:0]           ret_block_i,
  // MAC of a message (C_n, block order) with its job tag
  output logic                   mac_valid_o,
  output logic [JobTagWidth-1:0] mac_job_o,
  output logic [127:0]           mac_o,
  // a message or a request is held
  output logic                   busy_o
);

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned NumJobs = 2 ** JobTagWidth;
  localparam int unsigned PoolAddrWidth = $clog2(PoolBlocks);
  localparam int unsigned CntWidth = $clog2(PoolBlocks + 1);
  localparam int unsigned FlyCntWidth = $clog2(Slots + 1);
  localparam int unsigned KeyWidth = $bits(jice_key_size_e) + KeyBits;
  // The slot of a chained block that leaves the AES in the next cycle is known when the latency
  // is fixed: a delay line of RetLeadStages stages follows the requests taken
  localparam bit RetAhead = (AesFixedLatency != 0);
  localparam int unsigned RetLeadStages = RetAhead ? AesFixedLatency - 1 : 1;
  // The block RAM is split into slices of its word, each with its own read address register: a
  // macro of a grid is one load on every address bit, a net that synthesis does not buffer
  localparam int unsigned BlkSlices = 3;

  `JICE_STATIC_ASSERT(SlotsRange_A, (Slots >= 2) && (Slots <= CmacMaxSlots),
                      "Slots must be 2 to CmacMaxSlots")
  `JICE_STATIC_ASSERT(PoolRange_A, PoolBlocks >= 4, "PoolBlocks must be at least 4")
  `JICE_STATIC_ASSERT(AesLatencyRange_A, (AesFixedLatency == 0) || (AesFixedLatency >= 2),
                      "AesFixedLatency must be 0 (not fixed) or at least 2")

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PoolAddrWidth-1:0] pidx_t;  // entry of the block pool

  // Block RAM word: the block and whether it is the message's last
  typedef struct packed {
    logic         last;
    logic [127:0] data;
  } blk_word_t;

  typedef struct packed {
    jice_key_size_e size;
    logic [255:0]   key;
  } key_word_t;

  localparam int unsigned BlkWidth = $bits(blk_word_t);
  localparam int unsigned SliceWidth = (BlkWidth + BlkSlices - 1) / BlkSlices;

  // A choice of the round robin: a ready slot was found, and which
  typedef struct packed {
    logic  valid;
    slot_t slot;
  } rr_pick_t;

  // The first ready slot at or after prio, else the first one
  function automatic rr_pick_t rr_first(logic [Slots-1:0] ready, slot_t prio);
    rr_pick_t hi;
    rr_pick_t any;
    hi  = '0;
    any = '0;
    for (int unsigned s = Slots; s > 0; s--) begin
      if (ready[s-1]) begin
        any = '{valid: 1'b1, slot: slot_t'(s - 1)};
        if (slot_t'(s - 1) >= prio) begin
          hi = '{valid: 1'b1, slot: slot_t'(s - 1)};
        end
      end
    end
    return hi.valid ? hi : any;
  endfunction

  // The slot after s in round-robin order
  function automatic slot_t slot_after(slot_t s);
    return (s == slot_t'(Slots - 1)) ? '0 : s + 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Slot state
  // -----------------------------------------------------------------------------------------------
  logic       [Slots-1:0] busy_d;     // a message holds the slot (until its key row is zeroed)
  logic       [Slots-1:0] busy_q;
  logic       [Slots-1:0] fly_d;      // a block of the slot is in stage I or in the AES
  logic       [Slots-1:0] fly_q;
  logic       [Slots-1:0] fresh_d;    // no block has left the AES yet: the chain value is C_0
  logic       [Slots-1:0] fresh_q;
  logic       [CntWidth-1:0] cnt_d[Slots];  // pending blocks of the slot in the pool
  logic       [CntWidth-1:0] cnt_q[Slots];
  pidx_t                  head_d[Slots];  // pool entry of the slot's next block
  pidx_t                  head_q[Slots];
  pidx_t                  tail_d[Slots];  // pool entry of the slot's newest block
  pidx_t                  tail_q[Slots];
  logic [JobTagWidth-1:0] job_d[Slots];
  logic [JobTagWidth-1:0] job_q[Slots];
  slot_t                  map_d[NumJobs];  // slot of the message of each job tag in progress
  slot_t                  map_q[NumJobs];

  // -----------------------------------------------------------------------------------------------
  // Input: slot of the block and a pool entry
  // -----------------------------------------------------------------------------------------------
  logic  any_free;
  slot_t free_slot;
  slot_t in_slot;
  logic  in_take;
  logic  in_first;
  logic  scrub_d;      // zero the key row of scrub_slot_q in this cycle
  logic  scrub_q;
  slot_t scrub_slot_d;
  slot_t scrub_slot_q;
  logic  alloc_valid_d;
  logic  alloc_valid_q;  // a free pool entry waits in the allocation register
  pidx_t alloc_idx;      // ... this entry: the one the block of this cycle takes

  always_comb begin : p_free_slot
    any_free  = 1'b0;
    free_slot = '0;
    for (int unsigned s = Slots; s > 0; s--) begin
      if (!busy_q[s-1]) begin
        any_free  = 1'b1;
        free_slot = slot_t'(s - 1);
      end
    end
  end

  assign in_first = in_item_i.hash_first;
  assign in_slot  = in_first ? free_slot : map_q[in_item_i.job];
  // Every block needs a pool entry; a first block also a free slot and the key RAM's write port
  // (taken by a zeroing)
  assign in_ready_o = alloc_valid_q && (!in_first || (any_free && !scrub_q));
  assign in_take = in_valid_i && in_ready_o;

  // -----------------------------------------------------------------------------------------------
  // Stage R: the slot chosen by stage P in the last cycle; its key, head block and chain value
  // are read when stage I is free or is taken in this cycle
  // -----------------------------------------------------------------------------------------------
  logic       [Slots-1:0] ready_vec;    // busy, no block in flight, a block pending
  logic                   r_valid_d;    // stage R holds a slot to pick
  logic                   r_valid_q;
  logic                   r_cont_d;     // ... whose block leaves the AES (see stage P)
  logic                   r_cont_q;
  slot_t                  r_slot_d;
  slot_t                  r_slot_q;
  pidx_t                  r_head_d;     // head entry of r_slot_d after this cycle
  pidx_t                  r_head_blk_q[BlkSlices];  // read addresses of the block RAM slices
  pidx_t                  r_head_link_q;  // read address of the link RAM
  pidx_t                  r_head_free_q;  // entry returned to the free FIFO by the pick
  logic                   r_adv;        // stage I is free or is taken in this cycle
  slot_t                  rr_prio_d;
  slot_t                  rr_prio_q;
  logic                   pick;
  logic                   pick_fast;    // the picked slot's block leaves the AES now
  slot_t                  pick_slot;
  logic                   pick_cnt2;    // the picked slot holds two or more pending blocks
  logic                   aes_take;
  logic                   i_valid_d;
  logic                   i_valid_q;
  logic                   i_fast_d;
  logic                   i_fast_q;
  logic                   i_fresh_d;
  logic                   i_fresh_q;
  slot_t                  i_slot_d;
  slot_t                  i_slot_q;
  logic [127:0]           i_chain;      // C_(i-1) of the fast path: the block that just left

  for (genvar s = 0; s < Slots; s++) begin : g_ready
    assign ready_vec[s] = busy_q[s] && !fly_q[s] && (cnt_q[s] != '0);
  end

  assign aes_take  = aes_valid_o && aes_ready_i;
  assign r_adv     = !i_valid_q || aes_take;
  assign pick      = r_valid_q && r_adv;
  // With a fixed AES latency the slot held for its return is picked in the cycle its block
  // leaves the AES, with that block as the chain value; otherwise it has left a cycle earlier
  // and its chain value is in the chain RAM
  assign pick_fast = pick && r_cont_q && RetAhead;
  assign pick_slot = r_slot_q;
  assign pick_cnt2 = (cnt_q[r_slot_q] >= CntWidth'(2));

  always_comb begin : p_rr_prio
    rr_prio_d = rr_prio_q;
    if (pick && !r_cont_q) begin
      rr_prio_d = slot_after(r_slot_q);
    end
  end

  always_comb begin : p_stage_i
    i_valid_d = i_valid_q;
    i_fast_d  = i_fast_q;
    i_fresh_d = i_fresh_q;
    i_slot_d  = i_slot_q;
    if (r_adv) begin
      i_valid_d = pick;
      i_fast_d  = pick_fast;
      i_fresh_d = fresh_q[pick_slot] && !pick_fast;
      i_slot_d  = pick_slot;
    end
  end

  // The fast path's chain value: the AES output of the slot picked in its return cycle
  jice_gated_reg #(
    .T(logic [127:0])
  ) u_fast_chain (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (pick_fast),
    .d_i      (ret_block_i),
    .q_o      (i_chain)
  );

  // -----------------------------------------------------------------------------------------------
  // RAMs: blocks, keys, chain values
  // -----------------------------------------------------------------------------------------------
  logic                    blk_wr;
  pidx_t                   blk_wr_addr[BlkSlices];  // copies of alloc_idx, one per slice
  blk_word_t               blk_wr_data;
  blk_word_t               blk_rd_data;
  logic [BlkSlices*SliceWidth-1:0] blk_wr_pad;
  logic [BlkSlices*SliceWidth-1:0] blk_rd_pad;
  logic                    key_wr;
  slot_t                   key_wr_addr;
  key_word_t               key_wr_data;
  key_word_t               key_rd_data;
  logic                    chain_wr;
  logic                    chain_rd;
  logic [127:0]            chain_rd_data;

  assign blk_wr           = in_take;
  assign blk_wr_data.last = in_item_i.hash_last;
  assign blk_wr_data.data = in_item_i.data;
  assign blk_wr_pad       = (BlkSlices * SliceWidth)'(blk_wr_data);
  assign blk_rd_data      = blk_word_t'(blk_rd_pad[BlkWidth-1:0]);

  // The key row of a first block, or the zeroing of a freed slot's row (never in one cycle)
  assign key_wr      = (in_take && in_first) || scrub_q;
  assign key_wr_addr = scrub_q ? scrub_slot_q : free_slot;
  always_comb begin : p_key_wr
    key_wr_data = '0;
    if (!scrub_q) begin
      key_wr_data.size = in_aes_op_i.key_size;
      key_wr_data.key  = in_aes_op_i.key;
    end
  end

  // The chain RAM is read only off the fast path: the slot returning in this cycle (written
  // now) is then never the one read
  assign chain_wr = ret_valid_i && !ret_meta_i.last;
  assign chain_rd = pick && !pick_fast;

  // The pool's RAMs (block RAM slices, link RAM, free FIFO) take the macro grid of fewest macros
  // in the ASAP7 build, and each RAM's read address (the free FIFO's input) is a register of its
  // own: every macro of a grid is one more load on each address bit, a net that synthesis does
  // not buffer
  for (genvar b = 0; b < BlkSlices; b++) begin : g_blk_slice
    jice_ram_2p #(
      .Depth       (PoolBlocks),
      .Width       (SliceWidth),
      .FewestMacros(1'b1)
    ) u_blk_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .wr_en_i  (blk_wr),
      .wr_addr_i(blk_wr_addr[b]),
      .wr_data_i(blk_wr_pad[b*SliceWidth+:SliceWidth]),
      .rd_en_i  (pick),
      .rd_addr_i(r_head_blk_q[b]),
      .rd_data_o(blk_rd_pad[b*SliceWidth+:SliceWidth])
    );
  end

  jice_ram_2p #(
    .Depth(Slots),
    .Width(KeyWidth)
  ) u_key_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (key_wr),
    .wr_addr_i(key_wr_addr),
    .wr_data_i(key_wr_data),
    .rd_en_i  (pick),
    .rd_addr_i(pick_slot),
    .rd_data_o(key_rd_data)
  );

  jice_ram_2p #(
    .Depth(Slots),
    .Width(128)
  ) u_chain_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (chain_wr),
    .wr_addr_i(slot_t'(ret_meta_i.slot)),
    .wr_data_i(ret_block_i),
    .rd_en_i  (chain_rd),
    .rd_addr_i(pick_slot),
    .rd_data_o(chain_rd_data)
  );

  // -----------------------------------------------------------------------------------------------
  // Block pool: free entries and the per-slot lists
  // -----------------------------------------------------------------------------------------------
  // Entries are handed out first in address order after reset (init_idx_q), then from the free
  // FIFO, which takes the head entry of every pick (the block RAM has read it in that cycle; the
  // entry is written again at the earliest in the next cycle, and the read register holds the
  // block for stage I). The next entry to hand out waits in the allocation register (the block
  // RAM's write address, one copy per slice), refilled in the cycle it is taken: from the counter,
  // else from the free FIFO, else, when the FIFO is empty, with the entry freed by this cycle's
  // pick, which then bypasses the FIFO (the order of the entries is the FIFO's).
  // The link RAM holds each entry's successor in its slot's list: the tail's link is written in
  // the cycle after the successor is appended (address and data from registers), read when the
  // entry is picked while it has a successor (count of 2 or more); a read of the link written in
  // the same cycle takes the written value from its register instead (link_byp). The new head is
  // loaded from it in the next cycle (head_upd_q), when the slot has a block in flight and cannot
  // be picked.
  logic  init_left_d;    // entries not yet handed out since reset remain
  logic  init_left_q;
  pidx_t init_idx_d;
  pidx_t init_idx_q;
  logic  alloc_need;     // the allocation register is empty or its entry is taken now
  logic  alloc_load;     // ... and it is refilled
  logic  alloc_byp;      // ... with the entry freed by this cycle's pick
  pidx_t alloc_src;
  logic  free_valid;
  logic  free_pop;
  logic  free_push;
  pidx_t free_idx;
  logic  lw_valid_d;     // a link to write in the next cycle
  logic  lw_valid_q;
  pidx_t lw_addr_d;      // the tail whose link names the new block
  pidx_t lw_addr_q;
  pidx_t lw_data_q;      // the new block's entry
  logic [2*PoolAddrWidth-1:0] lw_word_q;  // lw_addr_q and lw_data_q
  logic  link_rd;
  logic  link_byp;       // the entry to read is the one whose link is written now
  logic  link_ram_rd;
  logic  link_byp_d;
  logic  link_byp_q;     // the last link read came from lw_data_q
  pidx_t link_byp_data_q;
  pidx_t link_ram_data;
  pidx_t link_rd_data;
  logic [$clog2(PoolBlocks+4)-1:0] free_count;  // entries in the free FIFO
  logic  head_upd_d;     // load the head of head_upd_slot_q from the link RAM in this cycle
  logic  head_upd_q;
  slot_t head_upd_slot_d;
  slot_t head_upd_slot_q;
  logic  free_room;      // the free FIFO has room (always: it holds every entry)

  assign alloc_need    = !alloc_valid_q || in_take;
  assign alloc_byp     = alloc_need && !init_left_q && !free_valid && pick;
  assign alloc_load    = alloc_need && (init_left_q || free_valid || pick);
  assign alloc_src     = init_left_q ? init_idx_q : (free_valid ? free_idx : r_head_free_q);
  assign alloc_valid_d = alloc_load || (alloc_valid_q && !in_take);
  assign free_pop      = alloc_need && !init_left_q && free_valid;
  assign free_push     = pick && !alloc_byp;

  always_comb begin : p_pool_init
    init_left_d = init_left_q;
    init_idx_d  = init_idx_q;
    if (alloc_need && init_left_q) begin
      init_idx_d  = init_idx_q + 1'b1;
      init_left_d = (init_idx_q != pidx_t'(PoolBlocks - 1));
    end
  end

  // The allocation register: the entry for the unit's logic, and a copy per block RAM slice
  // (separate clock gates, so the flow keeps the copies)
  jice_gated_reg #(
    .T(pidx_t)
  ) u_alloc (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (alloc_load),
    .d_i      (alloc_src),
    .q_o      (alloc_idx)
  );

  for (genvar b = 0; b < BlkSlices; b++) begin : g_alloc_blk
    jice_gated_reg #(
      .T(pidx_t)
    ) u_alloc (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .en_i     (alloc_load),
      .d_i      (alloc_src),
      .q_o      (blk_wr_addr[b])
    );
  end

  jice_ram_fifo #(
    .T           (pidx_t),
    .Depth       (PoolBlocks),
    .FewestMacros(1'b1)
  ) u_free_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .in_valid_i (free_push),
    .in_ready_o (free_room),
    .in_data_i  (r_head_free_q),
    .out_valid_o(free_valid),
    .out_ready_i(free_pop),
    .out_data_o (free_idx),
    .count_o    (free_count)
  );

  // The tail's link names the new block when the slot already holds one
  assign lw_valid_d = in_take && (cnt_q[in_slot] != '0);
  assign lw_addr_d  = tail_q[in_slot];

  jice_gated_reg #(
    .T(logic [2*PoolAddrWidth-1:0])
  ) u_link_wr (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (lw_valid_d),
    .d_i      ({lw_addr_d, alloc_idx}),
    .q_o      (lw_word_q)
  );

  assign lw_addr_q = lw_word_q[2*PoolAddrWidth-1:PoolAddrWidth];
  assign lw_data_q = lw_word_q[PoolAddrWidth-1:0];

  assign link_rd     = pick && pick_cnt2;
  assign link_byp    = lw_valid_q && (lw_addr_q == r_head_link_q);
  assign link_ram_rd = link_rd && !link_byp;
  assign link_byp_d  = link_rd ? link_byp : link_byp_q;

  jice_ram_2p #(
    .Depth       (PoolBlocks),
    .Width       (PoolAddrWidth),
    .FewestMacros(1'b1)
  ) u_link_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (lw_valid_q),
    .wr_addr_i(lw_addr_q),
    .wr_data_i(lw_data_q),
    .rd_en_i  (link_ram_rd),
    .rd_addr_i(r_head_link_q),
    .rd_data_o(link_ram_data)
  );

  jice_gated_reg #(
    .T(pidx_t)
  ) u_link_byp (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (link_rd && link_byp),
    .d_i      (lw_data_q),
    .q_o      (link_byp_data_q)
  );

  assign link_rd_data = link_byp_q ? link_byp_data_q : link_ram_data;

  assign head_upd_d      = link_rd;
  assign head_upd_slot_d = pick_slot;

  // -----------------------------------------------------------------------------------------------
  // Stage I: the AES request, C_(i-1) XOR M_i with the slot's key
  // -----------------------------------------------------------------------------------------------
  logic [127:0] i_chain_val;

  assign i_chain_val        = i_fresh_q ? '0 : (i_fast_q ? i_chain : chain_rd_data);
  assign aes_valid_o        = i_valid_q;
  assign aes_op_o.ctr       = i_chain_val ^ blk_rd_data.data;
  assign aes_op_o.key       = key_rd_data.key;
  assign aes_op_o.key_size  = key_rd_data.size;
  assign aes_meta_o.last    = blk_rd_data.last;
  assign aes_meta_o.slot    = CmacSlotWidth'(i_slot_q);

  // -----------------------------------------------------------------------------------------------
  // AES return: chain value or MAC; zeroing of a freed slot's key row
  // -----------------------------------------------------------------------------------------------
  slot_t ret_slot;

  assign ret_slot     = slot_t'(ret_meta_i.slot);
  assign mac_valid_o  = ret_valid_i && ret_meta_i.last;
  assign mac_job_o    = job_q[ret_slot];
  assign mac_o        = ret_block_i;
  assign scrub_d      = mac_valid_o;
  assign scrub_slot_d = ret_slot;

  // -----------------------------------------------------------------------------------------------
  // Slot state updates, one block per event
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_slot_flags
    busy_d  = busy_q;
    fly_d   = fly_q;
    fresh_d = fresh_q;
    if (scrub_q) begin
      busy_d[scrub_slot_q] = 1'b0;
    end
    if (ret_valid_i) begin
      fly_d[ret_slot]   = 1'b0;
      fresh_d[ret_slot] = 1'b0;
    end
    if (pick) begin
      fly_d[pick_slot] = 1'b1;
    end
    if (in_take && in_first) begin
      busy_d[free_slot]  = 1'b1;
      fresh_d[free_slot] = 1'b1;
    end
  end

  always_comb begin : p_slot_count
    for (int unsigned s = 0; s < Slots; s++) begin
      logic add;
      logic sub;
      add      = in_take && (in_slot == slot_t'(s));
      sub      = pick && (pick_slot == slot_t'(s));
      cnt_d[s] = cnt_q[s];
      head_d[s] = head_q[s];
      tail_d[s] = tail_q[s];
      job_d[s] = job_q[s];
      if (in_take && in_first && (free_slot == slot_t'(s))) begin
        job_d[s] = in_item_i.job;
      end
      if (head_upd_q && (head_upd_slot_q == slot_t'(s))) begin
        head_d[s] = link_rd_data;
      end
      if (add) begin
        tail_d[s] = alloc_idx;
        // the new block is the head of an empty list, or of one whose only block leaves now
        if ((cnt_q[s] == '0) || (sub && (cnt_q[s] == CntWidth'(1)))) begin
          head_d[s] = alloc_idx;
        end
      end
      if (add && !sub) begin
        cnt_d[s] = cnt_q[s] + 1'b1;
      end else if (!add && sub) begin
        cnt_d[s] = cnt_q[s] - 1'b1;
      end
    end
  end

  always_comb begin : p_map
    map_d = map_q;
    if (in_take && in_first) begin
      map_d[in_item_i.job] = free_slot;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stage P: the pick of stage R in the next cycle, from the state after this cycle's edge
  // -----------------------------------------------------------------------------------------------
  // The chained blocks that are not a message's last, by the cycles since their request was
  // taken: the last stage leaves the AES in the next cycle (fixed latency only)
  logic  ret_next_valid;  // a chained block that is not the last leaves the AES in the next cycle
  slot_t ret_next_slot;   // ... of this slot

  if (RetAhead) begin : g_lead
    logic [RetLeadStages-1:0] lead_valid_d;
    logic [RetLeadStages-1:0] lead_valid_q;
    slot_t                    lead_slot_q[RetLeadStages];
    logic                     lead_in;

    assign lead_in      = aes_take && !aes_meta_o.last;
    assign lead_valid_d = RetLeadStages'({lead_valid_q, lead_in});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lead_valid_q <= '0;
      end else begin
        lead_valid_q <= lead_valid_d;
      end
    end

    // Slot numbers: a stage loads when a block enters it
    for (genvar k = 0; k < RetLeadStages; k++) begin : g_stage
      slot_t slot_in;
      if (k == 0) begin : g_in
        assign slot_in = i_slot_q;
      end else begin : g_shift
        assign slot_in = lead_slot_q[k-1];
      end
      jice_gated_reg #(
        .T        (slot_t),
        .ClockGate(1'b0)
      ) u_slot (
        .clk_i    (clk_i),
        .test_en_i(test_en_i),
        .en_i     (lead_valid_d[k]),
        .d_i      (slot_in),
        .q_o      (lead_slot_q[k])
      );
    end

    assign ret_next_valid = lead_valid_q[RetLeadStages-1];
    assign ret_next_slot  = lead_slot_q[RetLeadStages-1];
  end else begin : g_no_lead
    assign ret_next_valid = 1'b0;
    assign ret_next_slot  = '0;
  end

  // Stage P evaluates the pick rule (the continuing slot first, then the round robin) on the
  // registers as they will be after this edge. Two signals of this cycle come late, from the AES
  // admission: the pick (it takes stage R's slot and moves the round robin) and the block taken
  // at the input (it can make its slot ready, or give the continuing slot its pending block).
  // The round robin is evaluated without this cycle's block, for both outcomes of the pick; the
  // block's slot goes first when it precedes that choice in round-robin order. The late signals
  // drive only the multiplexers in front of stage R's registers.
  logic     [Slots-1:0] ready_base;  // ready after this cycle, without this cycle's block
  logic                 add_new;     // this cycle's block, if taken, makes its slot ready
  logic                 add_ready;   // ... and it is taken
  slot_t                prio_pick;   // the round robin's start after a pick of stage R's slot
  rr_pick_t             rr_hold;     // the round robin's choice if stage R does not pick now
  rr_pick_t             rr_pick;     // ... if it picks now (its slot then has a block in flight)
  logic                 add_hold;    // the taken block's slot goes before rr_hold
  logic                 add_pick;    // ... before rr_pick
  logic                 cont_cand;   // a slot continues (its block leaves the AES)
  slot_t                cont_slot;
  logic                 cont_valid;  // ... and it has a pending block after this cycle
  pidx_t                cont_head;

  // Order of the round robin from prio: the slots from prio up, then those below it
  function automatic logic rr_before(slot_t a, slot_t b, slot_t prio);
    logic a_hi;
    logic b_hi;
    a_hi = (a >= prio);
    b_hi = (b >= prio);
    return (a_hi && !b_hi) || ((a_hi == b_hi) && (a < b));
  endfunction

  always_comb begin : p_ready_base
    for (int unsigned s = 0; s < Slots; s++) begin
      logic leave;  // the slot's block leaves the AES now (unrolled: ready after, unless picked)
      leave         = RetAhead && ret_valid_i && (ret_slot == slot_t'(s));
      ready_base[s] = busy_q[s] && (!fly_q[s] || leave) && (cnt_q[s] != '0);
    end
  end

  // A first block takes a free slot (nothing in flight); a later block makes its slot ready when
  // the slot has no pending block and none in flight (or, unrolled, its block leaves now)
  assign add_new   = (cnt_q[in_slot] == '0) &&
                     (in_first || (!fly_q[in_slot] ||
                                   (RetAhead && ret_valid_i && (ret_slot == in_slot))));
  assign add_ready = in_take && add_new;
  assign prio_pick = r_cont_q ? rr_prio_q : slot_after(r_slot_q);
  assign rr_hold   = rr_first(ready_base, rr_prio_q);
  assign rr_pick   = rr_first(ready_base & ~(Slots'(1) << r_slot_q), prio_pick);
  assign add_hold  = !rr_hold.valid || rr_before(in_slot, rr_hold.slot, rr_prio_q);
  assign add_pick  = !rr_pick.valid || rr_before(in_slot, rr_pick.slot, prio_pick);

  // The continuing slot: with a fixed AES latency the one whose block leaves the AES in the next
  // cycle, otherwise the one whose block leaves it now (its chain value is then written to the
  // chain RAM in this cycle, and stage R reads it in the next). Without a pending block its head
  // is the block taken now.
  assign cont_cand  = RetAhead ? ret_next_valid : (ret_valid_i && !ret_meta_i.last);
  assign cont_slot  = RetAhead ? ret_next_slot : ret_slot;
  assign cont_valid = cont_cand &&
                      ((cnt_q[cont_slot] != '0) || (in_take && (in_slot == cont_slot)));
  assign cont_head  = (cnt_q[cont_slot] == '0) ? alloc_idx : head_q[cont_slot];

  always_comb begin : p_stage_r
    r_cont_d = cont_valid;
    if (cont_valid) begin
      r_valid_d = 1'b1;
      r_slot_d  = cont_slot;
      r_head_d  = cont_head;
    end else if (pick) begin
      r_valid_d = rr_pick.valid || add_ready;
      r_slot_d  = (add_ready && add_pick) ? in_slot : rr_pick.slot;
      r_head_d  = (add_ready && add_pick) ? alloc_idx : head_q[rr_pick.slot];
    end else begin
      r_valid_d = rr_hold.valid || add_ready;
      r_slot_d  = (add_ready && add_hold) ? in_slot : rr_hold.slot;
      r_head_d  = (add_ready && add_hold) ? alloc_idx : head_q[rr_hold.slot];
    end
  end

  // The head entry of the chosen slot, one register per pool RAM (the flow does not merge two
  // banks behind separate clock gates): the RAMs' read addresses and the free FIFO's input
  for (genvar b = 0; b < BlkSlices; b++) begin : g_head_blk
    jice_gated_reg #(
      .T(pidx_t)
    ) u_head (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .en_i     (r_valid_d),
      .d_i      (r_head_d),
      .q_o      (r_head_blk_q[b])
    );
  end

  jice_gated_reg #(
    .T(pidx_t)
  ) u_head_link (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (r_valid_d),
    .d_i      (r_head_d),
    .q_o      (r_head_link_q)
  );

  jice_gated_reg #(
    .T(pidx_t)
  ) u_head_free (
    .clk_i    (clk_i),
    .test_en_i(test_en_i),
    .en_i     (r_valid_d),
    .d_i      (r_head_d),
    .q_o      (r_head_free_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      fly_q        <= '0;
      fresh_q      <= '0;
      cnt_q        <= '{default: '0};
      head_q       <= '{default: '0};
      tail_q       <= '{default: '0};
      init_left_q  <= 1'b1;
      alloc_valid_q <= 1'b0;
      lw_valid_q   <= 1'b0;
      link_byp_q   <= 1'b0;
      init_idx_q   <= '0;
      head_upd_q   <= 1'b0;
      head_upd_slot_q <= '0;
      job_q        <= '{default: '0};
      map_q        <= '{default: '0};
      rr_prio_q    <= '0;
      r_valid_q    <= 1'b0;
      r_cont_q     <= 1'b0;
      r_slot_q     <= '0;
      i_valid_q    <= 1'b0;
      i_fast_q     <= 1'b0;
      i_fresh_q    <= 1'b0;
      i_slot_q     <= '0;
      scrub_q      <= 1'b0;
      scrub_slot_q <= '0;
    end else begin
      busy_q       <= busy_d;
      fly_q        <= fly_d;
      fresh_q      <= fresh_d;
      cnt_q        <= cnt_d;
      head_q       <= head_d;
      tail_q       <= tail_d;
      init_left_q  <= init_left_d;
      alloc_valid_q <= alloc_valid_d;
      lw_valid_q   <= lw_valid_d;
      link_byp_q   <= link_byp_d;
      init_idx_q   <= init_idx_d;
      head_upd_q   <= head_upd_d;
      head_upd_slot_q <= head_upd_slot_d;
      job_q        <= job_d;
      map_q        <= map_d;
      rr_prio_q    <= rr_prio_d;
      r_valid_q    <= r_valid_d;
      r_cont_q     <= r_cont_d;
      r_slot_q     <= r_slot_d;
      i_valid_q    <= i_valid_d;
      i_fast_q     <= i_fast_d;
      i_fresh_q    <= i_fresh_d;
      i_slot_q     <= i_slot_d;
      scrub_q      <= scrub_d;
      scrub_slot_q <= scrub_slot_d;
    end
  end

  assign busy_o = (|busy_q) || i_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  // Input contract: CMAC items only, held while refused; a first block names a job tag with no
  // message in progress, a later block one with a message in progress that has not ended
  logic [NumJobs-1:0] job_live_d;  // a message of the job tag is in progress (first block in)
  logic [NumJobs-1:0] job_live_q;
  logic [NumJobs-1:0] job_open_d;  // ... and its last block has not come in yet
  logic [NumJobs-1:0] job_open_q;
  always_comb begin : p_job_live
    job_live_d = job_live_q;
    job_open_d = job_open_q;
    if (mac_valid_o) begin
      job_live_d[mac_job_o] = 1'b0;
    end
    if (in_take && in_first) begin
      job_live_d[in_item_i.job] = 1'b1;
      job_open_d[in_item_i.job] = 1'b1;
    end
    if (in_take && in_item_i.hash_last) begin
      job_open_d[in_item_i.job] = 1'b0;
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_live_q <= '0;
      job_open_q <= '0;
    end else begin
      job_live_q <= job_live_d;
      job_open_q <= job_open_d;
    end
  end
  // A refused block offered again is the same block (the crypto core withdraws a block for a
  // cycle while the AES admission refuses its marker; the formatter's hold is checked there)
  `JICE_ASSERT(InStable_A, in_valid_i && !in_ready_o |=> !in_valid_i || ($stable(in_item_i)
                           && $stable(in_aes_op_i)))
  `JICE_ASSERT(InKind_A, in_valid_i |-> (in_item_i.kind == ITEM_CMAC))
  `JICE_ASSERT(InFirstFree_A, in_valid_i && in_first |-> !job_live_q[in_item_i.job])
  `JICE_ASSERT(InJobLive_A, in_valid_i && !in_first |-> job_open_q[in_item_i.job])
  `JICE_ASSERT(InSlotBusy_A, in_take && !in_first |-> busy_q[in_slot])
  // AES request held while not taken
  `JICE_ASSERT(AesStable_A, aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(aes_op_o)
                            && $stable(aes_meta_o))
  // A return names a busy slot with a block in flight; a MAC names the slot's job
  logic ret_ok;  // the returning slot exists, is busy and has its one block in the AES
  assign ret_ok = (32'(ret_meta_i.slot) < Slots) && fly_q[ret_slot] && busy_q[ret_slot] &&
                  !(i_valid_q && (i_slot_q == ret_slot));
  `JICE_ASSERT(RetInFlight_A, ret_valid_i |-> ret_ok)
  `JICE_ASSERT(MacLive_A, mac_valid_o |-> job_live_q[mac_job_o] && (map_q[mac_job_o] == ret_slot))
  // Slot bookkeeping: counts within the region, a free slot holds nothing, a pick finds a
  // pending block of a busy slot without a block in flight (or the fast path's slot)
  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    `JICE_ASSERT(PendRange_A, cnt_q[s] <= CntWidth'(PoolBlocks))
    `JICE_ASSERT(FreeEmpty_A, !busy_q[s] |-> !fly_q[s] && (cnt_q[s] == '0))
  end
  // Pool credits: every entry is pending in a slot, in the free FIFO or not yet handed out
  logic [CntWidth+SlotWidth:0] pend_sum;
  always_comb begin : p_pend_sum
    pend_sum = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      pend_sum = pend_sum + (CntWidth + SlotWidth + 1)'(cnt_q[s]);
    end
  end
  logic [CntWidth+SlotWidth:0] free_held;  // entries in the free FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_held <= '0;
    end else begin
      free_held <= free_held + (CntWidth + SlotWidth + 1)'(free_push) -
                   (CntWidth + SlotWidth + 1)'(free_pop);
    end
  end
  logic [31:0] init_held;  // entries not yet handed out since reset
  assign init_held = init_left_q ? (PoolBlocks - 32'(init_idx_q)) : 32'd0;
  `JICE_ASSERT(PoolCredits_A,
               32'(pend_sum) + 32'(free_held) + init_held + 32'(alloc_valid_q) == PoolBlocks)
  `JICE_ASSERT(FreePushRoom_A, free_push |-> free_room)
  `JICE_ASSERT(FreeCount_A, 32'(free_count) == 32'(free_held))
  `JICE_ASSERT(FreePopValid_A, free_pop |-> free_valid)
  // The head of a slot is reloaded from the link RAM in the cycle after its pick; the slot
  // cannot be picked in that cycle (its block is in flight)
  `JICE_ASSERT(HeadUpdNoPick_A, head_upd_q && pick |-> (pick_slot != head_upd_slot_q))
  `JICE_ASSERT(PickPending_A, pick |-> (cnt_q[pick_slot] != '0))
  `JICE_ASSERT(PickReady_A, pick && !pick_fast |-> ready_vec[pick_slot])
  // Stage R holds the pick that the rule gives on the registers of its own cycle: the continuing
  // slot, else the round robin over the ready slots; and its address registers hold that slot's
  // head entry (never one reloaded from the link RAM in this cycle)
  rr_pick_t rr_live;       // the round robin of this cycle's registers
  logic     ret_cont_blk;  // a chained block that is not its message's last leaves the AES now
  logic     ret_cont;      // ... and its slot has a pending block
  logic     head_match;    // every address register holds the head of stage R's slot
  assign rr_live      = rr_first(ready_vec, rr_prio_q);
  assign ret_cont_blk = ret_valid_i && !ret_meta_i.last;
  assign ret_cont     = ret_cont_blk && (cnt_q[ret_slot] != '0);
  always_comb begin : p_head_match
    head_match = (r_head_link_q == head_q[r_slot_q]) && (r_head_free_q == head_q[r_slot_q]);
    for (int unsigned b = 0; b < BlkSlices; b++) begin
      head_match &= (r_head_blk_q[b] == head_q[r_slot_q]);
    end
  end
  `JICE_ASSERT(PickHead_A, r_valid_q |-> head_match)
  `JICE_ASSERT(HeadNext_A, r_valid_q |-> !(head_upd_q && (head_upd_slot_q == r_slot_q)))
  `JICE_ASSERT(PickRr_A, r_valid_q && !r_cont_q |-> rr_live.valid && (r_slot_q == rr_live.slot))
  `JICE_ASSERT(PickNone_A, !r_valid_q |-> !rr_live.valid && !(RetAhead && ret_cont))
  if (RetAhead) begin : g_fast_check
    // The delay line names the slot of every chained block in the cycle before it leaves the
    // AES (the fixed latency), so the continuing slot is picked in the cycle its block leaves
    `JICE_ASSERT(PickFast_A, r_cont_q == ret_cont)
    `JICE_ASSERT(PickFastSlot_A, r_cont_q |-> (r_slot_q == ret_slot))
    `JICE_ASSERT(RetLead_A, ret_next_valid |=> ret_cont_blk && (ret_slot == $past(ret_next_slot)))
    `JICE_ASSERT(RetLeadBack_A, ret_cont_blk |-> $past(ret_next_valid))
  end else begin : g_cont_check
    // The slot whose block left the AES in the last cycle with a pending block is stage R's,
    // ready now (its chain value in the chain RAM)
    `JICE_ASSERT(PickCont_A, ret_cont |=> r_cont_q && (r_slot_q == $past(ret_slot)))
    `JICE_ASSERT(
      PickContBack_A,
      r_cont_q |-> ready_vec[r_slot_q] && $past(ret_cont_blk) && (r_slot_q == $past(ret_slot)))
  end
  logic scrub_ok;  // the zeroed row's slot holds no block and no first block takes the port
  assign scrub_ok = busy_q[scrub_slot_q] && !fly_q[scrub_slot_q] && (cnt_q[scrub_slot_q] == '0) &&
                    !(in_take && in_first);
  `JICE_ASSERT(ScrubIdle_A, scrub_q |-> scrub_ok)
  // Blocks in flight counted two ways: the slots' flags and the requests taken minus returns
  logic [FlyCntWidth-1:0] fly_cnt_d;
  logic [FlyCntWidth-1:0] fly_cnt_q;
  always_comb begin : p_fly_cnt
    fly_cnt_d = fly_cnt_q;
    if (aes_take && !ret_valid_i) begin
      fly_cnt_d = fly_cnt_q + 1'b1;
    end else if (ret_valid_i && !aes_take) begin
      fly_cnt_d = fly_cnt_q - 1'b1;
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_cnt_q <= '0;
    end else begin
      fly_cnt_q <= fly_cnt_d;
    end
  end
  `JICE_ASSERT(InFlightCount_A, 32'($countones(fly_q)) == 32'(fly_cnt_q) + 32'(i_valid_q))
`endif

endmodule : jice_cmac_chain
