// Scheduler list walk: checks the entries of one job slot at a time, in slot order.
//
// For the slot at the walk pointer (its first list reads all requested) it reads the entries of
// the AAD, text and output lists in order from the list buffer as they land, two cycles per
// entry (buffer read, then check), with a 17-bit running sum per list. Checks of an entry, in
// the order of the programming model ("Status codes", lists): read error (ST_RD_ERR), then its
// length: zero or a sum past the field (MAL_LIST), then its pointer: bits at or above AddrWidth
// (MAL_ADDR); a ninth entry needed gives MAL_LIST. Reserved entry bytes are ignored. The first
// failure ends the walk. When the walk reaches the last requested entry of a list before its
// sum, it requests the next entries (cont_*, up to ListReadEntries, never past a page end) and
// waits for them. The result (done_o, res_o) is given once every read of the slot has landed
// (pend_i = 0), so that the slot can be freed as soon as its segments are emitted.
// Buffer reads: rd_en_o only with rd_gnt_i (the emitter has the port first); the entry read is
// used in the next cycle, before any later read replaces the buffer output.
// Latency: two cycles per landed entry; done_o once the walk ends and every read has landed.
// Handshakes: valid/ready on cont; rd_en_o only with rd_gnt_i; done_o is a pulse.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_sched_types.svh"
module jice_sched_list_walk
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_sched_walk_t = `JICE_SCHED_WALK_T(Cfg),
  localparam int unsigned PendWidth = 3
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    test_en_i,  // opens the clock gate for scan
  // slot at the walk pointer: present, its walk request and read state
  input  logic                    slot_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // queue: read requests only
  input  jice_sched_walk_t        walk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [ListCntWidth-1:0] fetched_i [NumLists],  // entries requested per list
  input  logic [ListCntWidth-1:0] landed_i  [NumLists],  // entries landed per list
  input  logic [PendWidth-1:0]    pend_i,                // reads of the slot not fully landed
  // list buffer read port (shared with the emitter, which has priority)
  input  logic                    rd_gnt_i,
  output logic                    rd_en_o,
  output jice_list_e              rd_list_o,
  output logic [ListEntWidth-1:0] rd_ent_o,
  input  jice_list_ent_t          rd_data_i,
  input  logic                    rd_high_i,  // pointer of the entry read above AddrWidth
  // continuation read of the list being walked
  output logic                    cont_valid_o,
  input  logic                    cont_ready_i,
  output logic [AddrWidth-1:0]    cont_addr_o,
  output jice_list_e              cont_list_o,
  output logic [ListCntWidth-1:0] cont_n_o,
  // walk of the slot done: its result (the walk pointer advances)
  output logic                    done_o,
  output jice_sched_lres_t        res_o
);

  localparam int unsigned SumWidth = LenWidth + 1;

  typedef enum logic [2:0] {
    WK_IDLE = 3'd0,  // wait for a slot whose first reads are requested
    WK_RD   = 3'd1,  // read the next entry once it has landed
    WK_CHK  = 3'd2,  // check the entry
    WK_CONT = 3'd3,  // request the next entries of the list
    WK_WAIT = 3'd4   // wait for every read of the slot to land, then give the result
  } wk_state_e;

  wk_state_e               state_d;
  wk_state_e               state_q;
  jice_list_e              cur_d;
  jice_list_e              cur_q;
  logic [ListEntWidth-1:0] ent_d;
  logic [ListEntWidth-1:0] ent_q;
  logic [SumWidth-1:0]     sum_d;
  logic [SumWidth-1:0]     sum_q;
  logic [ListCntWidth-1:0] cnt_d     [NumLists];
  logic [ListCntWidth-1:0] cnt_q     [NumLists];
  jice_status_e            st_d;
  jice_status_e            st_q;
  jice_mal_e               det_d;
  jice_mal_e               det_q;
  logic [AddrWidth-1:0]    cont_addr_d;  // address of the next entry to request
  logic [AddrWidth-1:0]    cont_addr_q;

  // ---------------------------------------------------------------------------------------------
  // Lists of the slot
  // ---------------------------------------------------------------------------------------------
  logic [AddrWidth-1:0] base  [NumLists];
  logic [LenWidth-1:0]  total [NumLists];
  logic [NumLists-1:0]  need;
  jice_list_sel_t       first_sel;
  jice_list_sel_t       next_sel;   // next needed list after the current one

  assign base[LIST_AAD]   = walk_i.aad_ptr;
  assign base[LIST_TEXT]  = walk_i.text_ptr;
  assign base[LIST_OUT]   = walk_i.out_ptr;
  assign total[LIST_AAD]  = walk_i.aad_len;
  assign total[LIST_TEXT] = walk_i.text_len;
  assign total[LIST_OUT]  = walk_i.text_len;
  assign need             = {walk_i.out_list && (walk_i.text_len != '0), walk_i.text_len != '0,
                             walk_i.aad_len != '0};
  assign first_sel        = jice_next_list(need, 0);
  assign next_sel         = jice_next_list(need, 32'(cur_q) + 1);

  // ---------------------------------------------------------------------------------------------
  // Entry check
  // ---------------------------------------------------------------------------------------------
  jice_ent_fail_e      fail;
  logic                ent_failed;
  logic [SumWidth-1:0] sum_new;
  logic                last_requested;  // the entry checked is the last one requested

  assign ent_failed     = (rd_data_i.len == '0);
  assign fail           = jice_ent_fail_e'(rd_data_i.ptr[0]);
  assign sum_new        = sum_q + SumWidth'(rd_data_i.len);
  assign last_requested = (ListCntWidth'(ent_q) + 1'b1 == fetched_i[cur_q]);
  // Next entry to request: base + fetched * 16 (registered before the request)
  assign cont_addr_d    = {base[cur_q][AddrWidth-1:4] + (AddrWidth - 4)'(fetched_i[cur_q]), 4'h0};

  assign rd_en_o   = (state_q == WK_RD) && (landed_i[cur_q] > ListCntWidth'(ent_q)) && rd_gnt_i;
  assign rd_list_o = cur_q;
  assign rd_ent_o  = ent_q;

  assign cont_valid_o = (state_q == WK_CONT);
  assign cont_addr_o  = cont_addr_q;
  assign cont_list_o  = cur_q;
  assign cont_n_o     = jice_list_read_entries(cont_addr_q[11:4], fetched_i[cur_q]);

  assign done_o = (state_q == WK_WAIT) && (pend_i == '0);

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

  always_comb begin
    state_d = state_q;
    cur_d   = cur_q;
    ent_d   = ent_q;
    sum_d   = sum_q;
    cnt_d   = cnt_q;
    st_d    = st_q;
    det_d   = det_q;
    unique case (state_q)
      WK_IDLE: begin
        if (slot_valid_i) begin
          for (int unsigned l = 0; l < NumLists; l++) begin
            cnt_d[l] = '0;
          end
          st_d    = ST_OK;
          det_d   = MAL_NONE;
          cur_d   = first_sel.list;
          ent_d   = '0;
          sum_d   = '0;
          state_d = first_sel.found ? WK_RD : WK_WAIT;
        end
      end
      WK_RD: begin
        if (rd_en_o) begin
          state_d = WK_CHK;
        end
      end
      WK_CHK: begin
        state_d = WK_RD;
        if (ent_failed) begin
          state_d = WK_WAIT;
          st_d    = ST_MALFORMED;
          det_d   = MAL_LIST;
          if (fail == ENT_FAIL_RD_ERR) begin
            st_d  = ST_RD_ERR;
            det_d = MAL_NONE;
          end
        end else if (sum_new > SumWidth'(total[cur_q])) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_LIST;
          state_d = WK_WAIT;
        end else if (rd_high_i) begin
          st_d    = ST_MALFORMED;
          det_d   = MAL_ADDR;
          state_d = WK_WAIT;
        end else if (sum_new == SumWidth'(total[cur_q])) begin
          cnt_d[cur_q] = ListCntWidth'(ent_q) + 1'b1;
          cur_d        = next_sel.list;
          ent_d        = '0;
          sum_d        = '0;
          state_d      = next_sel.found ? WK_RD : WK_WAIT;
        end else if (ent_q == ListEntWidth'(MaxListEntries - 1)) begin
          // a ninth entry would be needed
          st_d    = ST_MALFORMED;
          det_d   = MAL_LIST;
          state_d = WK_WAIT;
        end else begin
          ent_d = ent_q + 1'b1;
          sum_d = sum_new;
          if (last_requested) begin
            state_d = WK_CONT;
          end
        end
      end
      WK_CONT: begin
        if (cont_ready_i) begin
          state_d = WK_RD;
        end
      end
      WK_WAIT: begin
        if (done_o) begin
          state_d = WK_IDLE;
        end
      end
      default: state_d = WK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WK_IDLE;
      cur_q   <= LIST_AAD;
      ent_q   <= '0;
      sum_q   <= '0;
      st_q    <= ST_OK;
      det_q   <= MAL_NONE;
      for (int unsigned l = 0; l < NumLists; l++) begin
        cnt_q[l] <= '0;
      end
    end else begin
      state_q <= state_d;
      cur_q   <= cur_d;
      ent_q   <= ent_d;
      sum_q   <= sum_d;
      st_q    <= st_d;
      det_q   <= det_d;
      for (int unsigned l = 0; l < NumLists; l++) begin
        cnt_q[l] <= cnt_d[l];
      end
    end
  end

  // Datapath: the address of the next entries of the list being walked, clocked only in the
  // check cycle of an entry
  logic cont_addr_en;
  logic cont_addr_clk;

  assign cont_addr_en = (state_q == WK_CHK);

  jice_clk_gate u_cont_addr_cg (
    .clk_i    (clk_i),
    .en_i     (cont_addr_en),
    .test_en_i(test_en_i),
    .clk_o    (cont_addr_clk)
  );

  always_ff @(posedge cont_addr_clk) begin
    cont_addr_q <= cont_addr_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(StateLegal_A, state_q <= WK_WAIT)
  `JICE_ASSERT(ContHold_A, cont_valid_o && !cont_ready_i |=> cont_valid_o && $stable(cont_addr_o)
                           && $stable(cont_n_o))
  // An entry is read only after it has landed, and within the entries requested
  `JICE_ASSERT(
    RdLanded_A,
    !rd_en_o || ((landed_i[cur_q] > ListCntWidth'(ent_q)) && (landed_i[cur_q] <= fetched_i[cur_q])))
  `JICE_ASSERT(RdGranted_A, !rd_en_o || rd_gnt_i)
`ifndef JICE_NO_ASSERT
  logic counts_match;  // each list of the job, and only those, has entries in the result
  assign counts_match = ((cnt_q[LIST_AAD] != '0) == need[LIST_AAD]) &&
                        ((cnt_q[LIST_TEXT] != '0) == need[LIST_TEXT]) &&
                        ((cnt_q[LIST_OUT] != '0) == need[LIST_OUT]);
`endif
  // A continuation reads at least one entry, within the eight of the list
  `JICE_ASSERT(
    ContLegal_A,
    !cont_valid_o || ((cont_n_o != '0) && (fetched_i[cur_q] < ListCntWidth'(MaxListEntries))))
  // The walked list is a needed list; the result covers only lists of the job
  `JICE_ASSERT(CurNeeded_A, !(state_q inside {WK_RD, WK_CHK, WK_CONT}) || need[cur_q])
  `JICE_ASSERT(ResCounts_A, !done_o || (st_q != ST_OK) || counts_match)
  `JICE_ASSERT(ResStatus_A, !done_o || (st_q inside {ST_OK, ST_RD_ERR, ST_MALFORMED}))

endmodule : jice_sched_list_walk
