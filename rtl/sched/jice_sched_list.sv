// Scheduler gather and scatter lists: concurrent walks of up to IssueWindow gather jobs.
//
// Decode starts a walk (walk_valid_i, no ready) for every gather job with ST_OK as it is
// decoded, ahead of its issue; each walk takes the next of IssueWindow job slots (slots are
// taken and freed in job order; decode's credit guarantees a free one). Three stages work on
// the slots in order, each behind the previous one:
//   request: the first read of each list with a nonzero length (up to ListReadEntries entries,
//     never past the list's 4 KiB page), one request per cycle, so the list reads of several
//     jobs are in flight at once;
//   walk (jice_sched_list_walk): entry checks as the entries land, continuation reads, result;
//   emit (jice_sched_list_emit): result to issue when the job reaches the head, then segments.
// Entries land in the list buffer RAM at {slot, list, entry} with their checks precomputed (a
// failed read or a zero length in place of the pointer, a high pointer in a flag RAM beside). A
// record FIFO says where each read's words land; its depth covers every read the slots can have
// outstanding, and each slot owns its buffer entries, so RD_LIST data is accepted on every cycle.
// Continuation reads of the walk go before first reads; a request presented is held until taken.
// Latency of a walk: the list read latency, two cycles per entry walked; a job's segments leave
// at one per cycle once it reaches the head of issue.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_sched_types.svh"
module jice_sched_list
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_sched_walk_t = `JICE_SCHED_WALK_T(Cfg),
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg),
  localparam int unsigned EntryBeats = ListEntryBytes / DataBytes  // bus words per list entry
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             test_en_i,  // opens the clock gates for scan
  // walk request of a gather job, always accepted
  input  logic             walk_valid_i,
  input  jice_sched_walk_t walk_i,
  // walk result of the job at the head of issue
  output logic             res_valid_o,
  input  logic             res_ready_i,
  output jice_sched_lres_t res_o,
  // segments of a job with ST_OK
  output logic             rseg_valid_o,
  input  logic             rseg_ready_i,
  output jice_seg_t        rseg_o,
  output logic             wseg_valid_o,
  input  logic             wseg_ready_i,
  output jice_seg_t        wseg_o,
  // list read requests
  output logic             req_valid_o,
  input  logic             req_ready_i,
  output jice_rd_req_t     req_o,
  // list read data (client RD_LIST), always accepted
  input  logic             data_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // user and byte count: the record gives the slot
  input  jice_rd_data_t    data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // a walk is in progress
  output logic             busy_o
);

  `JICE_STATIC_ASSERT(EntryBeats_A, EntryBeats inside {1, 2}, "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(MaxEntries_A, MaxListEntries == 8, "list buffer sized for eight entries")
  `JICE_STATIC_ASSERT(EntryWord_A, $bits(jice_list_ent_t) == 64, "a list entry is one 64-bit word")

  localparam int unsigned Slots = IssueWindow;
  localparam int unsigned PtrWidth = ListSlotWidth + 1;  // slot pointers with a wrap bit
  // Reads outstanding: the first reads of every slot and one continuation of the walked slot
  localparam int unsigned RecDepth = NumLists * Slots + 1;
  localparam int unsigned PendWidth = 3;  // reads of one slot: three first, one continuation
  localparam int unsigned EntWidth = $bits(jice_list_ent_t);

  // Read record: where the words of one list read land
  typedef struct packed {
    logic [ListSlotWidth-1:0] slot;
    jice_list_e               list;
    logic [ListEntWidth-1:0]  start;
    logic [ListCntWidth-1:0]  n;
  } rec_t;

  // ---------------------------------------------------------------------------------------------
  // Slots: pointers in job order (emit <= walk <= request <= alloc) and per-slot state
  // ---------------------------------------------------------------------------------------------
  logic [PtrWidth-1:0]      alloc_ptr_d;
  logic [PtrWidth-1:0]      alloc_ptr_q;
  logic [PtrWidth-1:0]      req_ptr_d;
  logic [PtrWidth-1:0]      req_ptr_q;
  logic [PtrWidth-1:0]      walk_ptr_d;
  logic [PtrWidth-1:0]      walk_ptr_q;
  logic [PtrWidth-1:0]      emit_ptr_d;
  logic [PtrWidth-1:0]      emit_ptr_q;
  jice_sched_walk_t         slot_walk_q [Slots];            // walk request of the slot
  logic [ListCntWidth-1:0]  fetched_d   [Slots][NumLists];  // entries requested
  logic [ListCntWidth-1:0]  fetched_q   [Slots][NumLists];
  logic [ListCntWidth-1:0]  landed_d    [Slots][NumLists];  // entries landed
  logic [ListCntWidth-1:0]  landed_q    [Slots][NumLists];
  logic [PendWidth-1:0]     pend_d      [Slots];            // reads not fully landed
  logic [PendWidth-1:0]     pend_q      [Slots];
  jice_sched_lres_t         slot_res_q  [Slots];            // walk result

  logic [ListSlotWidth-1:0] alloc_slot;
  logic [ListSlotWidth-1:0] req_slot;
  logic [ListSlotWidth-1:0] walk_slot;
  logic [ListSlotWidth-1:0] emit_slot;
  logic [PtrWidth-1:0]      used;
  logic                     walk_done;
  jice_sched_lres_t         walk_res;
  logic                     emit_free;

  assign alloc_slot = alloc_ptr_q[ListSlotWidth-1:0];
  assign req_slot   = req_ptr_q[ListSlotWidth-1:0];
  assign walk_slot  = walk_ptr_q[ListSlotWidth-1:0];
  assign emit_slot  = emit_ptr_q[ListSlotWidth-1:0];
  assign used       = alloc_ptr_q - emit_ptr_q;

  // ---------------------------------------------------------------------------------------------
  // Request stage: first reads of the slot at the request pointer
  // ---------------------------------------------------------------------------------------------
  logic [NumLists-1:0]     rq_done_d;  // lists of the slot already requested
  logic [NumLists-1:0]     rq_done_q;
  logic                    rq_active;
  logic [NumLists-1:0]     rq_need;
  logic [NumLists-1:0]     rq_pend;
  jice_list_sel_t          rq_sel;
  logic [AddrWidth-1:0]    rq_base [NumLists];
  logic                    first_valid;
  logic                    first_fire;
  logic [ListCntWidth-1:0] first_n;
  logic                    rq_advance;

  assign rq_active           = (req_ptr_q != alloc_ptr_q);
  assign rq_base[LIST_AAD]   = slot_walk_q[req_slot].aad_ptr;
  assign rq_base[LIST_TEXT]  = slot_walk_q[req_slot].text_ptr;
  assign rq_base[LIST_OUT]   = slot_walk_q[req_slot].out_ptr;
  assign rq_need             = {slot_walk_q[req_slot].out_list &&
                                (slot_walk_q[req_slot].text_len != '0),
                                slot_walk_q[req_slot].text_len != '0,
                                slot_walk_q[req_slot].aad_len != '0};
  assign rq_pend             = rq_active ? (rq_need & ~rq_done_q) : '0;
  assign rq_sel              = jice_next_list(rq_pend, 0);
  assign first_valid         = rq_sel.found;
  assign first_n             = jice_list_read_entries(rq_base[rq_sel.list][11:4], '0);
  // The slot is done when its last pending list is requested, or at once if it has none
  assign rq_advance = rq_active && ((rq_pend == '0) ||
                      (first_fire && ((rq_pend & ~(NumLists'(1) << rq_sel.list)) == '0)));

  always_comb begin
    rq_done_d = rq_done_q;
    if (rq_advance) begin
      rq_done_d = '0;
    end else if (first_fire) begin
      rq_done_d = rq_done_q | (NumLists'(1) << rq_sel.list);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read requests: the walk's continuation first; a presented request is held until taken
  // ---------------------------------------------------------------------------------------------
  logic                    cont_valid;
  logic                    cont_fire;
  logic [AddrWidth-1:0]    cont_addr;
  jice_list_e              cont_list;
  logic [ListCntWidth-1:0] cont_n;
  logic                    req_hold_d;  // a request was presented and not taken
  logic                    req_hold_q;
  logic                    sel_cont_d;  // the request presented is the continuation
  logic                    sel_cont_q;
  logic                    req_fire;
  logic                    rec_in_ready;
  rec_t                    rec_in;

  assign sel_cont_d = req_hold_q ? sel_cont_q : cont_valid;
  assign req_hold_d = req_valid_o && !req_ready_i;
  assign req_fire   = req_valid_o && req_ready_i;
  assign first_fire = req_fire && !sel_cont_d;
  assign cont_fire  = req_fire && sel_cont_d;

  always_comb begin
    req_valid_o  = (sel_cont_d ? cont_valid : first_valid) && rec_in_ready;
    req_o        = '0;
    req_o.client = RD_LIST;
    req_o.last   = 1'b1;
    rec_in       = '0;
    if (sel_cont_d) begin
      req_o.addr   = cont_addr;
      req_o.user   = UserWidth'(slot_walk_q[walk_slot].qid);
      req_o.qid    = 3'(slot_walk_q[walk_slot].qid);
      rec_in.slot  = walk_slot;
      rec_in.list  = cont_list;
      rec_in.start = ListEntWidth'(fetched_q[walk_slot][cont_list]);
      rec_in.n     = cont_n;
    end else begin
      req_o.addr   = rq_base[rq_sel.list];
      req_o.user   = UserWidth'(slot_walk_q[req_slot].qid);
      req_o.qid    = 3'(slot_walk_q[req_slot].qid);
      rec_in.slot  = req_slot;
      rec_in.list  = rq_sel.list;
      rec_in.start = '0;
      rec_in.n     = first_n;
    end
    req_o.len = LenWidth'({rec_in.n, 4'b0});
  end

  logic rec_valid;
  logic rec_pop;
  rec_t rec;

  // Entries on clk_i with enables: not among the unit's clock-gated banks
  jice_fifo #(
    .T        (rec_t),
    .Depth    (RecDepth),
    .ClockGate(1'b0)
  ) u_rec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (req_fire),
    .in_ready_o (rec_in_ready),
    .in_data_i  (rec_in),
    .out_valid_o(rec_valid),
    .out_ready_i(rec_pop),
    .out_data_o (rec),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------------------------
  // Landing: entries of the head record, in order, with their checks
  // ---------------------------------------------------------------------------------------------
  logic [ListEntWidth-1:0]     land_ent_d;
  logic [ListEntWidth-1:0]     land_ent_q;
  logic                        land_beat_d;  // second word of an entry (64-bit bus)
  logic                        land_beat_q;
  logic                        ent_done;     // an entry is complete this cycle
  logic [63:0]                 ent_ptr;      // entry bytes 0..7
  logic [LenWidth-1:0]         ent_len;      // entry bytes 8..9
  logic                        ent_err;
  jice_list_ent_t              ent_in;
  logic [ListRamAddrWidth-1:0] wr_addr;

  if (EntryBeats == 1) begin : g_land_one
    assign ent_done    = data_valid_i;
    assign ent_ptr     = data_i.data[63:0];
    assign ent_len     = data_i.data[64+:LenWidth];
    assign ent_err     = data_i.err;
    assign land_beat_d = 1'b0;
    logic unused_beat;
    assign unused_beat = land_beat_q;
  end else begin : g_land_two
    logic [63:0] word0_q;
    logic        err0_q;
    assign ent_done    = data_valid_i && land_beat_q;
    assign ent_ptr     = word0_q;
    assign ent_len     = data_i.data[0+:LenWidth];
    assign ent_err     = err0_q || data_i.err;
    assign land_beat_d = data_valid_i ? !land_beat_q : land_beat_q;
    logic word0_en;
    logic word0_clk;

    assign word0_en = data_valid_i && !land_beat_q;

    jice_clk_gate u_word0_cg (
      .clk_i    (clk_i),
      .en_i     (word0_en),
      .test_en_i(test_en_i),
      .clk_o    (word0_clk)
    );

    always_ff @(posedge word0_clk) begin
      word0_q <= data_i.data[63:0];
      err0_q  <= data_i.err;
    end
  end

  // Checks precomputed: a read error or a zero length is stored with length 0 and its code in
  // place of the pointer; the pointer flag is kept beside (the walk checks it after the length)
  logic ent_high_in;

  always_comb begin
    ent_in.ptr = ent_ptr[AddrWidth-1:0];
    ent_in.len = ent_len;
    if (ent_err) begin
      ent_in.ptr = AddrWidth'(ENT_FAIL_RD_ERR);
      ent_in.len = '0;
    end else if (ent_len == '0) begin
      ent_in.ptr = AddrWidth'(ENT_FAIL_ZERO_LEN);
    end
  end

  assign ent_high_in = jice_ptr_high(ent_ptr);

  assign wr_addr = {rec.slot, rec.list, rec.start + land_ent_q};
  assign rec_pop = ent_done && (ListCntWidth'(land_ent_q) + 1'b1 == rec.n);

  always_comb begin
    land_ent_d = land_ent_q;
    if (ent_done) begin
      land_ent_d = rec_pop ? '0 : land_ent_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // List buffer; the emitter has the read port first
  // ---------------------------------------------------------------------------------------------
  logic                        walk_rd_en;
  jice_list_e                  walk_rd_list;
  logic [ListEntWidth-1:0]     walk_rd_ent;
  logic                        emit_rd_en;
  jice_list_e                  emit_rd_list;
  logic [ListEntWidth-1:0]     emit_rd_ent;
  logic                        rd_en;
  logic [ListRamAddrWidth-1:0] rd_addr;
  logic [EntWidth-1:0]         rd_data;
  jice_list_ent_t              rd_ent;
  logic                        rd_high;

  assign rd_en   = emit_rd_en || walk_rd_en;
  assign rd_addr = emit_rd_en ? {emit_slot, emit_rd_list, emit_rd_ent} :
                                {walk_slot, walk_rd_list, walk_rd_ent};
  assign rd_ent  = jice_list_ent_t'(rd_data);

  jice_ram_2p #(
    .Depth(ListRamDepth),
    .Width(EntWidth)
  ) u_list_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (ent_done),
    .wr_addr_i(wr_addr),
    .wr_data_i(ent_in),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data)
  );

  // Pointer flag of each entry: same addresses and read timing as the list buffer
  jice_ram_2p #(
    .Depth(ListRamDepth),
    .Width(1)
  ) u_high_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (ent_done),
    .wr_addr_i(wr_addr),
    .wr_data_i(ent_high_in),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_high)
  );

  // ---------------------------------------------------------------------------------------------
  // Walk and emit stages
  // ---------------------------------------------------------------------------------------------
  jice_sched_list_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .slot_valid_i(walk_ptr_q != req_ptr_q),
    .walk_i      (slot_walk_q[walk_slot]),
    .fetched_i   (fetched_q[walk_slot]),
    .landed_i    (landed_q[walk_slot]),
    .pend_i      (pend_q[walk_slot]),
    .rd_gnt_i    (!emit_rd_en),
    .rd_en_o     (walk_rd_en),
    .rd_list_o   (walk_rd_list),
    .rd_ent_o    (walk_rd_ent),
    .rd_data_i   (rd_ent),
    .rd_high_i   (rd_high),
    .cont_valid_o(cont_valid),
    .cont_ready_i(cont_fire),
    .cont_addr_o (cont_addr),
    .cont_list_o (cont_list),
    .cont_n_o    (cont_n),
    .done_o      (walk_done),
    .res_o       (walk_res)
  );

  jice_sched_list_emit u_emit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_en_i   (test_en_i),
    .slot_valid_i(emit_ptr_q != walk_ptr_q),
    .slot_res_i  (slot_res_q[emit_slot]),
    .res_valid_o (res_valid_o),
    .res_ready_i (res_ready_i),
    .res_o       (res_o),
    .rseg_valid_o(rseg_valid_o),
    .rseg_ready_i(rseg_ready_i),
    .rseg_o      (rseg_o),
    .wseg_valid_o(wseg_valid_o),
    .wseg_ready_i(wseg_ready_i),
    .wseg_o      (wseg_o),
    .rd_en_o     (emit_rd_en),
    .rd_list_o   (emit_rd_list),
    .rd_ent_o    (emit_rd_ent),
    .rd_data_i   (rd_ent),
    .free_o      (emit_free)
  );

  // ---------------------------------------------------------------------------------------------
  // Pointer and slot state next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    alloc_ptr_d = alloc_ptr_q + PtrWidth'(walk_valid_i);
    req_ptr_d   = req_ptr_q + PtrWidth'(rq_advance);
    walk_ptr_d  = walk_ptr_q + PtrWidth'(walk_done);
    emit_ptr_d  = emit_ptr_q + PtrWidth'(emit_free);
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [PendWidth-1:0] pend_add;
      logic [PendWidth-1:0] pend_sub;
      fetched_d[s] = fetched_q[s];
      landed_d[s]  = landed_q[s];
      pend_add     = PendWidth'(req_fire && (rec_in.slot == ListSlotWidth'(s)));
      pend_sub     = PendWidth'(rec_pop && (rec.slot == ListSlotWidth'(s)));
      pend_d[s]    = pend_q[s] + pend_add - pend_sub;
      if (walk_valid_i && (alloc_slot == ListSlotWidth'(s))) begin
        for (int unsigned l = 0; l < NumLists; l++) begin
          fetched_d[s][l] = '0;
          landed_d[s][l]  = '0;
        end
      end
      if (req_fire && (rec_in.slot == ListSlotWidth'(s))) begin
        fetched_d[s][rec_in.list] = fetched_q[s][rec_in.list] + rec_in.n;
      end
      if (ent_done && (rec.slot == ListSlotWidth'(s))) begin
        landed_d[s][rec.list] = landed_q[s][rec.list] + 1'b1;
      end
    end
  end

  assign busy_o = (used != '0) || rec_valid;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      req_ptr_q   <= '0;
      walk_ptr_q  <= '0;
      emit_ptr_q  <= '0;
      rq_done_q   <= '0;
      req_hold_q  <= 1'b0;
      sel_cont_q  <= 1'b0;
      land_ent_q  <= '0;
      land_beat_q <= 1'b0;
      for (int unsigned s = 0; s < Slots; s++) begin
        pend_q[s] <= '0;
        for (int unsigned l = 0; l < NumLists; l++) begin
          fetched_q[s][l] <= '0;
          landed_q[s][l]  <= '0;
        end
      end
    end else begin
      alloc_ptr_q <= alloc_ptr_d;
      req_ptr_q   <= req_ptr_d;
      walk_ptr_q  <= walk_ptr_d;
      emit_ptr_q  <= emit_ptr_d;
      rq_done_q   <= rq_done_d;
      req_hold_q  <= req_hold_d;
      sel_cont_q  <= sel_cont_d;
      land_ent_q  <= land_ent_d;
      land_beat_q <= land_beat_d;
      for (int unsigned s = 0; s < Slots; s++) begin
        pend_q[s] <= pend_d[s];
        for (int unsigned l = 0; l < NumLists; l++) begin
          fetched_q[s][l] <= fetched_d[s][l];
          landed_q[s][l]  <= landed_d[s][l];
        end
      end
    end
  end

  // Datapath: the walk request of each slot (three pointers and two lengths, behind a clock
  // gate) and its result
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic             walk_en;
    logic             walk_clk;
    jice_sched_walk_t walk_q;
    logic             res_en;  // this slot takes the walk result

    assign walk_en = walk_valid_i && (alloc_slot == ListSlotWidth'(s));

    jice_clk_gate u_walk_cg (
      .clk_i    (clk_i),
      .en_i     (walk_en),
      .test_en_i(test_en_i),
      .clk_o    (walk_clk)
    );

    always_ff @(posedge walk_clk) begin
      walk_q <= walk_i;
    end

    assign slot_walk_q[s] = walk_q;

    assign res_en = walk_done && (walk_slot == ListSlotWidth'(s));

    always_ff @(posedge clk_i) begin
      if (res_en) begin
        slot_res_q[s] <= walk_res;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // Decode's credit keeps a slot free for every walk request
  `JICE_ASSERT(SlotFree_A, !walk_valid_i || (used < PtrWidth'(Slots)))
`ifndef JICE_NO_ASSERT
  logic [PtrWidth-1:0] walked;     // slots behind the walk pointer
  logic [PtrWidth-1:0] requested;  // slots behind the request pointer
  logic                land_slot_used;
  assign walked         = walk_ptr_q - emit_ptr_q;
  assign requested      = req_ptr_q - emit_ptr_q;
  assign land_slot_used = (ListSlotWidth'(rec.slot - emit_slot) < ListSlotWidth'(used)) ||
                          (used == PtrWidth'(Slots));
`endif
  `JICE_ASSERT(PtrOrder_A, (walked <= requested) && (requested <= used))
  `JICE_ASSERT(ReqHold_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  // The record FIFO is deep enough for every read the slots can have outstanding
  `JICE_ASSERT(RecRoom_A, !(first_valid || cont_valid) || rec_in_ready)
  `JICE_ASSERT(DataExpected_A, !data_valid_i || rec_valid)
`ifndef JICE_NO_ASSERT
  logic data_legal;
  assign data_legal = (data_i.client == RD_LIST) && (data_i.nbytes == BeatCntWidth'(DataBytes));
`endif
  `JICE_ASSERT(DataClient_A, !data_valid_i || data_legal)
  `JICE_ASSERT(DataLastAtRecEnd_A, !(data_valid_i && data_i.last) || rec_pop)
  `JICE_ASSERT(RecInRange_A,
               !rec_valid || ((32'(rec.start) + 32'(rec.n) <= MaxListEntries) && (rec.n != '0)))
  // Landing writes only entries of an occupied slot that were requested and have not landed
  `JICE_ASSERT(LandInSlot_A, !ent_done || land_slot_used)
  `JICE_ASSERT(LandInOrder_A,
               !ent_done || (landed_q[rec.slot][rec.list] == ListCntWidth'(rec.start + land_ent_q)))
  // A slot is freed only once every read of it has landed
  `JICE_ASSERT(FreeLanded_A, !emit_free || (pend_q[emit_slot] == '0))
  for (genvar s = 0; s < Slots; s++) begin : g_chk
    for (genvar l = 0; l < NumLists; l++) begin : g_list
      `JICE_ASSERT(LandedBound_A, landed_q[s][l] <= fetched_q[s][l])
      `JICE_ASSERT(FetchedBound_A, fetched_q[s][l] <= ListCntWidth'(MaxListEntries))
    end
    `JICE_ASSERT(PendBound_A, pend_q[s] <= PendWidth'(NumLists + 1))
  end

endmodule : jice_sched_list
