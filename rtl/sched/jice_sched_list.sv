// Scheduler gather and scatter list walker, one gather job at a time.
//
// Requests the AAD, text and output lists of the job up front (one read segment each, up to
// eight 16-byte entries but never past the list's 4 KiB page, so no read touches a page the
// list does not use), then walks the entries in order: AAD, text, output. A list that reaches
// the page end before its lengths sum to the job length is continued with a second read at the
// next page. Entries land in a list buffer RAM with their checks precomputed; space is reserved
// by construction (each list owns eight entries), so RD_LIST data is accepted on every cycle.
// Entry checks, in order: read error (ST_RD_ERR), reserved bytes (MAL_RESERVED), pointer above
// AddrWidth (MAL_ADDR), zero length, running sum above the job length, or eight entries without
// reaching it (MAL_LIST). The first failure ends the walk. The result leaves only after all read
// data of the job has landed.
// With ST_OK the segments follow the result: output list entries on wseg first, then AAD and
// text entries on rseg. Output first means the write DMA holds all of the job's destinations
// before any of its text can reach it, so a stalled read-segment stream cannot block them.
// Timing: two cycles per entry walked, two per segment emitted, plus the read latency.
module jice_sched_list
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  // walk request of one gather job
  input  logic             walk_valid_i,
  output logic             walk_ready_o,
  input  jice_sched_walk_t walk_i,
  // walk result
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
  /* verilator lint_off UNUSEDSIGNAL */  // user and byte count: one list read per record
  input  jice_rd_data_t    data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // a walk is in progress
  output logic             busy_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(EntryBeats_A, EntryBeats inside {1, 2}, "DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(MaxEntries_A, MaxListEntries == 8, "list buffer sized for eight entries")

  localparam int unsigned RecDepth = 4;  // three first reads and one continuation
  localparam int unsigned SumWidth = LenWidth + 1;
  localparam int unsigned EntWidth = $bits(jice_list_ent_t);
  localparam logic [ListCntWidth-1:0] MaxEnt = ListCntWidth'(MaxListEntries);

  typedef enum logic [3:0] {
    WK_IDLE    = 4'd0,
    WK_REQ     = 4'd1,  // first read of each list
    WK_RD      = 4'd2,  // read the next entry once it has landed
    WK_CHK     = 4'd3,  // check the entry
    WK_CONT    = 4'd4,  // continuation read at the next page
    WK_DRAIN   = 4'd5,  // wait for all read data of the job
    WK_RES     = 4'd6,  // result to issue
    WK_EM_RD   = 4'd7,  // read an entry to emit
    WK_EM_PUSH = 4'd8   // present the segment
  } wk_state_e;

  // Read record: where the words of one list read land
  typedef struct packed {
    jice_list_e              list;
    logic [ListEntWidth-1:0] start;
    logic [ListCntWidth-1:0] n;
  } rec_t;

  wk_state_e state_d, state_q;
  jice_sched_walk_t wk_q;
  logic [NumLists-1:0] need_d, need_q;  // list has a nonzero length
  logic [NumLists-1:0] req_pend_d, req_pend_q;
  logic [ListCntWidth-1:0] fetched_d [NumLists];
  logic [ListCntWidth-1:0] fetched_q [NumLists];
  logic [ListCntWidth-1:0] landed_d  [NumLists];
  logic [ListCntWidth-1:0] landed_q  [NumLists];
  logic [ListCntWidth-1:0] cnt_d     [NumLists];
  logic [ListCntWidth-1:0] cnt_q     [NumLists];
  jice_list_e cur_d, cur_q;
  logic [ListEntWidth-1:0] ent_d, ent_q;
  logic [SumWidth-1:0] sum_d, sum_q;
  jice_status_e st_d, st_q;
  jice_mal_e det_d, det_q;
  logic [AddrWidth-1:0] cont_addr_d, cont_addr_q;  // next page of the list being walked

  // ---------------------------------------------------------------------------------------------
  // List helpers
  // ---------------------------------------------------------------------------------------------
  logic [AddrWidth-1:0]    base [NumLists];
  logic [LenWidth-1:0]     total [NumLists];
  logic [ListCntWidth-1:0] first_n [NumLists];  // entries of the first read

  assign base[LIST_AAD]   = wk_q.aad_ptr;
  assign base[LIST_TEXT]  = wk_q.text_ptr;
  assign base[LIST_OUT]   = wk_q.out_ptr;
  assign total[LIST_AAD]  = wk_q.aad_len;
  assign total[LIST_TEXT] = wk_q.text_len;
  assign total[LIST_OUT]  = wk_q.text_len;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      logic [7:0] page_ent;  // entry index of the list start within its page
      page_ent = base[l][11:4];
      first_n[l] = (page_ent >= 8'(PageEntries - MaxListEntries)) ?
                   ListCntWidth'(9'(PageEntries) - 9'(page_ent)) : MaxEnt;
    end
  end

  // First list at or after l that is needed (for the walk), or with segments (for the emit)
  function automatic logic [2:0] next_list(logic [NumLists-1:0] mask, int unsigned from);
    logic [2:0] r;  // {found, list}
    r = '0;
    for (int unsigned l = NumLists; l > 0; l--) begin
      if ((l - 1 >= from) && mask[l-1]) begin
        r = {1'b1, 2'(l - 1)};
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read requests and records
  // ---------------------------------------------------------------------------------------------
  logic       req_fire;
  jice_list_e req_list;
  logic [2:0] req_sel;
  rec_t       rec_in;
  logic       rec_in_ready;
  logic       rec_valid;
  logic       rec_pop;
  rec_t       rec;

  assign req_sel     = next_list(req_pend_q, 0);
  assign cont_addr_d = {base[cur_q][AddrWidth-1:12] + 1'b1, 12'h000};
  assign req_list = (state_q == WK_CONT) ? cur_q : jice_list_e'(req_sel[1:0]);

  always_comb begin
    req_valid_o = ((state_q == WK_REQ) && req_sel[2]) || (state_q == WK_CONT);
    req_o        = '0;
    req_o.client = RD_LIST;
    req_o.user   = UserWidth'(wk_q.qid);
    req_o.last   = 1'b1;
    rec_in       = '0;
    rec_in.list  = req_list;
    if (state_q == WK_CONT) begin
      req_o.addr   = cont_addr_q;
      rec_in.start = ListEntWidth'(fetched_q[cur_q]);
      rec_in.n     = MaxEnt - fetched_q[cur_q];
    end else begin
      req_o.addr   = base[req_list];
      rec_in.start = '0;
      rec_in.n     = first_n[req_list];
    end
    req_o.len = LenWidth'({rec_in.n, 4'b0});
  end

  assign req_fire = req_valid_o && req_ready_i;

  jice_fifo #(
    .T    (rec_t),
    .Depth(RecDepth)
  ) u_rec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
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
  // Landing: entries of the head record, in order
  // ---------------------------------------------------------------------------------------------
  logic [ListEntWidth-1:0] land_ent_d, land_ent_q;
  logic land_beat_d, land_beat_q;  // second word of an entry (64-bit bus)
  logic                    ent_done;                  // an entry is complete this cycle
  jice_list_ent_t          ent_in;
  logic [ListRamAddrWidth-1:0] wr_addr;

  if (EntryBeats == 1) begin : g_land_one
    assign ent_done        = data_valid_i;
    assign ent_in.ptr      = data_i.data[AddrWidth-1:0];
    assign ent_in.len      = data_i.data[64+:LenWidth];
    assign ent_in.err      = data_i.err;
    assign ent_in.rsv_bad  = |data_i.data[127:64+LenWidth];
    assign ent_in.addr_bad = jice_ptr_high(data_i.data[63:0]);
    assign land_beat_d     = 1'b0;
    logic unused_beat;
    assign unused_beat = land_beat_q;
  end else begin : g_land_two
    logic [63:0] word0_q;
    logic        err0_q;
    assign ent_done        = data_valid_i && land_beat_q;
    assign ent_in.ptr      = word0_q[AddrWidth-1:0];
    assign ent_in.len      = data_i.data[0+:LenWidth];
    assign ent_in.err      = err0_q || data_i.err;
    assign ent_in.rsv_bad  = |data_i.data[63:LenWidth];
    assign ent_in.addr_bad = jice_ptr_high(word0_q);
    assign land_beat_d     = data_valid_i ? !land_beat_q : land_beat_q;
    always_ff @(posedge clk_i) begin
      if (data_valid_i && !land_beat_q) begin
        word0_q <= data_i.data[63:0];
        err0_q  <= data_i.err;
      end
    end
  end

  assign wr_addr = {rec.list, rec.start + land_ent_q};
  assign rec_pop = ent_done && (ListCntWidth'(land_ent_q) + 1'b1 == rec.n);

  always_comb begin
    land_ent_d = land_ent_q;
    if (ent_done) begin
      land_ent_d = rec_pop ? '0 : land_ent_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // List buffer
  // ---------------------------------------------------------------------------------------------
  logic                        rd_en;
  logic [ListRamAddrWidth-1:0] rd_addr;
  logic [EntWidth-1:0]         rd_data;
  jice_list_ent_t              ent;

  assign rd_en   = ((state_q == WK_RD) && (landed_q[cur_q] > ListCntWidth'(ent_q))) ||
                   (state_q == WK_EM_RD);
  assign rd_addr = {cur_q, ent_q};
  assign ent     = jice_list_ent_t'(rd_data);

  jice_ram_2p #(
    .Depth(ListRamDepth),
    .Width(EntWidth)
  ) u_list_ram (
    .clk_i    (clk_i),
    .wr_en_i  (ent_done),
    .wr_addr_i(wr_addr),
    .wr_data_i(ent_in),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Walk state machine
  // ---------------------------------------------------------------------------------------------
  logic [SumWidth-1:0] sum_new;
  logic                walk_fire;
  logic                res_fire;
  logic                seg_fire;
  logic [2:0]          walk_next;   // next needed list after cur_q
  logic [NumLists-1:0] has_segs;
  logic [2:0]          emit_first;  // first list to emit: output, then AAD, then text
  logic [2:0]          emit_next;
  logic [2:0]          walk_first;  // first needed list

  assign walk_fire = walk_valid_i && walk_ready_o;
  assign res_fire  = res_valid_o && res_ready_i;
  assign sum_new   = sum_q + SumWidth'(ent.len);
  assign walk_next = next_list(need_q, 32'(cur_q) + 1);

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      has_segs[l] = (cnt_q[l] != '0);
    end
  end

  // Emit order output, AAD, text: the output list first, then the read lists in order
  assign emit_first = has_segs[LIST_OUT] ? {1'b1, LIST_OUT} : next_list(has_segs, 0);
  assign emit_next  = (cur_q == LIST_OUT) ? next_list(has_segs & 3'b011, 0) :
                      next_list(has_segs & 3'b011, 32'(cur_q) + 1);
  assign walk_first = next_list(need_q, 0);

  assign walk_ready_o = (state_q == WK_IDLE);
  assign res_valid_o  = (state_q == WK_RES);
  assign busy_o       = (state_q != WK_IDLE);

  always_comb begin
    res_o        = '0;
    res_o.status = st_q;
    res_o.detail = det_q;
    if (st_q == ST_OK) begin
      res_o.aad_n  = cnt_q[LIST_AAD];
      res_o.text_n = cnt_q[LIST_TEXT];
      res_o.out_n  = cnt_q[LIST_OUT];
    end
  end

  // Segments: the entry read in WK_EM_RD is held by the RAM while presented
  assign rseg_valid_o = (state_q == WK_EM_PUSH) && (cur_q != LIST_OUT);
  assign wseg_valid_o = (state_q == WK_EM_PUSH) && (cur_q == LIST_OUT);
  assign rseg_o.addr  = ent.ptr;
  assign rseg_o.len   = ent.len;
  assign wseg_o.addr  = ent.ptr;
  assign wseg_o.len   = ent.len;
  assign seg_fire     = (rseg_valid_o && rseg_ready_i) || (wseg_valid_o && wseg_ready_i);

  always_comb begin
    state_d    = state_q;
    need_d     = need_q;
    req_pend_d = req_pend_q;
    fetched_d  = fetched_q;
    cnt_d      = cnt_q;
    cur_d      = cur_q;
    ent_d      = ent_q;
    sum_d      = sum_q;
    st_d       = st_q;
    det_d      = det_q;
    unique case (state_q)
      WK_IDLE: begin
        if (walk_fire) begin
          need_d     = {walk_i.text_len != '0, walk_i.text_len != '0, walk_i.aad_len != '0};
          req_pend_d = need_d;
          for (int unsigned l = 0; l < NumLists; l++) begin
            fetched_d[l] = '0;
            cnt_d[l]     = '0;
          end
          st_d    = ST_OK;
          det_d   = MAL_NONE;
          state_d = WK_REQ;
        end
      end
      WK_REQ: begin
        if (req_fire) begin
          req_pend_d[req_list] = 1'b0;
          fetched_d[req_list]  = first_n[req_list];
        end
        if (!req_sel[2]) begin
          // all first reads sent: walk the first needed list, or finish an empty job
          if (!walk_first[2]) begin
            state_d = WK_DRAIN;
          end else begin
            cur_d   = jice_list_e'(walk_first[1:0]);
            ent_d   = '0;
            sum_d   = '0;
            state_d = WK_RD;
          end
        end
      end
      WK_RD: begin
        if (rd_en) begin
          state_d = WK_CHK;
        end
      end
      WK_CHK: begin
        state_d = WK_RD;
        if (ent.err) begin
          st_d    = ST_RD_ERR;
          state_d = WK_DRAIN;
        end else if (ent.rsv_bad) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_RESERVED;
          state_d = WK_DRAIN;
        end else if (ent.addr_bad) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_ADDR;
          state_d = WK_DRAIN;
        end else if ((ent.len == '0) || (sum_new > SumWidth'(total[cur_q]))) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_LIST;
          state_d = WK_DRAIN;
        end else if (sum_new == SumWidth'(total[cur_q])) begin
          cnt_d[cur_q] = ListCntWidth'(ent_q) + 1'b1;
          if (walk_next[2]) begin
            cur_d = jice_list_e'(walk_next[1:0]);
            ent_d = '0;
            sum_d = '0;
          end else begin
            state_d = WK_DRAIN;
          end
        end else if (ent_q == ListEntWidth'(MaxListEntries - 1)) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_LIST;
          state_d = WK_DRAIN;
        end else begin
          ent_d = ent_q + 1'b1;
          sum_d = sum_new;
          if (ListCntWidth'(ent_q) + 1'b1 == fetched_q[cur_q]) begin
            state_d = WK_CONT;
          end
        end
      end
      WK_CONT: begin
        if (req_fire) begin
          fetched_d[cur_q] = MaxEnt;
          state_d          = WK_RD;
        end
      end
      WK_DRAIN: begin
        if (!rec_valid) begin
          state_d = WK_RES;
        end
      end
      WK_RES: begin
        if (res_fire) begin
          if ((st_q == ST_OK) && emit_first[2]) begin
            cur_d   = jice_list_e'(emit_first[1:0]);
            ent_d   = '0;
            state_d = WK_EM_RD;
          end else begin
            state_d = WK_IDLE;
          end
        end
      end
      WK_EM_RD: begin
        state_d = WK_EM_PUSH;
      end
      WK_EM_PUSH: begin
        if (seg_fire) begin
          if (ListCntWidth'(ent_q) + 1'b1 == cnt_q[cur_q]) begin
            if (emit_next[2]) begin
              cur_d   = jice_list_e'(emit_next[1:0]);
              ent_d   = '0;
              state_d = WK_EM_RD;
            end else begin
              state_d = WK_IDLE;
            end
          end else begin
            ent_d   = ent_q + 1'b1;
            state_d = WK_EM_RD;
          end
        end
      end
      default: state_d = WK_IDLE;
    endcase
  end

  // Entries landed per list
  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      landed_d[l] = landed_q[l];
      if (walk_fire) begin
        landed_d[l] = '0;
      end else if (ent_done && (rec.list == jice_list_e'(l))) begin
        landed_d[l] = landed_q[l] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WK_IDLE;
      need_q      <= '0;
      req_pend_q  <= '0;
      cur_q       <= LIST_AAD;
      ent_q       <= '0;
      sum_q       <= '0;
      st_q        <= ST_OK;
      det_q       <= MAL_NONE;
      land_ent_q  <= '0;
      land_beat_q <= 1'b0;
      for (int unsigned l = 0; l < NumLists; l++) begin
        fetched_q[l] <= '0;
        landed_q[l]  <= '0;
        cnt_q[l]     <= '0;
      end
    end else begin
      state_q     <= state_d;
      need_q      <= need_d;
      req_pend_q  <= req_pend_d;
      cur_q       <= cur_d;
      ent_q       <= ent_d;
      sum_q       <= sum_d;
      st_q        <= st_d;
      det_q       <= det_d;
      land_ent_q  <= land_ent_d;
      land_beat_q <= land_beat_d;
      for (int unsigned l = 0; l < NumLists; l++) begin
        fetched_q[l] <= fetched_d[l];
        landed_q[l]  <= landed_d[l];
        cnt_q[l]     <= cnt_d[l];
      end
    end
  end

  // Datapath: the walk request, and the next page of the list being walked
  always_ff @(posedge clk_i) begin
    if (walk_fire) begin
      wk_q <= walk_i;
    end
    if (state_q == WK_CHK) begin
      cont_addr_q <= cont_addr_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(ReqHold_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `JICE_ASSERT(ResHold_A, res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o))
  `JICE_ASSERT(RsegHold_A, rseg_valid_o && !rseg_ready_i |=> rseg_valid_o && $stable(rseg_o))
  `JICE_ASSERT(WsegHold_A, wseg_valid_o && !wseg_ready_i |=> wseg_valid_o && $stable(wseg_o))
  `JICE_ASSERT(RecRoom_A, !req_fire || rec_in_ready)
  `JICE_ASSERT(DataExpected_A, !data_valid_i || rec_valid)
`ifndef JICE_NO_ASSERT
  logic data_legal;
  assign data_legal = (data_i.client == RD_LIST) && (data_i.nbytes == BeatCntWidth'(DataBytes));
`endif
  `JICE_ASSERT(DataClient_A, !data_valid_i || data_legal)
  `JICE_ASSERT(DataLastAtRecEnd_A, !(data_valid_i && data_i.last) || rec_pop)
  `JICE_ASSERT(RecInRange_A,
               !rec_valid || ((32'(rec.start) + 32'(rec.n) <= MaxListEntries) && (rec.n != '0)))
  `JICE_ASSERT(StateLegal_A, state_q <= WK_EM_PUSH)
  `JICE_ASSERT(EmitCounted_A, state_q != WK_EM_PUSH || (ListCntWidth'(ent_q) < cnt_q[cur_q]))
  `JICE_ASSERT(SegOneHot_A, !(rseg_valid_o && wseg_valid_o))
  for (genvar l = 0; l < NumLists; l++) begin : g_chk
    `JICE_ASSERT(LandedBound_A, landed_q[l] <= fetched_q[l])
  end

endmodule : jice_sched_list
