// Scheduler list emitter: the walk result and the segments of one job slot at a time, in slot
// order.
//
// For the slot at the emit pointer (its walk done) it presents the walk result to issue
// (res_valid_o until res_ready_i, which comes when the job reaches the head of issue). With
// ST_OK it then emits the job's list entries as segments: the output list on wseg first, then
// the AAD and text lists on rseg. Output first means the write DMA holds every destination of
// the job before any of its text can reach it, so a stalled read-segment stream cannot block
// them. free_o (the emit pointer advances) comes with the last segment, or with the result of a
// job without segments.
// Buffer reads: the emitter has the read port first. An entry read in one cycle is presented
// in the next; it is kept in a register while the segment waits, because the walker may read
// the buffer meanwhile. With a ready sink one segment leaves per cycle (the next entry is read
// in the cycle the previous segment is taken).
// Latency: an entry read in cycle t is a segment from cycle t + 1.
// Handshakes: valid/ready on res, rseg and wseg; free_o is a pulse.
`include "jice_assert.svh"
module jice_sched_list_emit
  import jice_pkg::*;
  import jice_sched_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    test_en_i,  // opens the clock gates for scan
  // slot at the emit pointer: walk done, its result
  input  logic                    slot_valid_i,
  input  jice_sched_lres_t        slot_res_i,
  // walk result to issue
  output logic                    res_valid_o,
  input  logic                    res_ready_i,
  output jice_sched_lres_t        res_o,
  // segments of a job with ST_OK
  output logic                    rseg_valid_o,
  input  logic                    rseg_ready_i,
  output jice_seg_t               rseg_o,
  output logic                    wseg_valid_o,
  input  logic                    wseg_ready_i,
  output jice_seg_t               wseg_o,
  // list buffer read port (priority over the walker)
  output logic                    rd_en_o,
  output jice_list_e              rd_list_o,
  output logic [ListEntWidth-1:0] rd_ent_o,
  input  jice_list_ent_t          rd_data_i,
  // slot done (the emit pointer advances)
  output logic                    free_o
);

  typedef enum logic [1:0] {
    EM_RES  = 2'd0,  // present the result of the slot
    EM_RD   = 2'd1,  // read the first entry to emit
    EM_PUSH = 2'd2   // present a segment; read the next entry when it is taken
  } em_state_e;

  em_state_e               state_d;
  em_state_e               state_q;
  jice_list_e              cur_d;
  jice_list_e              cur_q;
  logic [ListEntWidth-1:0] ent_d;
  logic [ListEntWidth-1:0] ent_q;
  logic                    fresh_d;  // the buffer output holds the entry presented
  logic                    fresh_q;
  jice_list_ent_t          seg_q;    // the entry presented, after its first cycle

  logic [ListCntWidth-1:0] cnt [NumLists];
  logic [NumLists-1:0]     has_segs;
  jice_list_sel_t          first_sel;  // output, then AAD, then text
  jice_list_sel_t          next_sel;   // after the current list
  logic                    res_fire;
  logic                    seg_fire;
  logic                    list_more;  // more entries of the current list
  jice_list_ent_t          seg;

  assign cnt[LIST_AAD]  = slot_res_i.aad_n;
  assign cnt[LIST_TEXT] = slot_res_i.text_n;
  assign cnt[LIST_OUT]  = slot_res_i.out_n;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      has_segs[l] = (slot_res_i.status == ST_OK) && (cnt[l] != '0);
    end
  end

  assign first_sel = has_segs[LIST_OUT] ? jice_list_sel_t'{found: 1'b1, list: LIST_OUT} :
                     jice_next_list(has_segs, 0);
  assign next_sel  = (cur_q == LIST_OUT) ? jice_next_list(has_segs & 3'b011, 0) :
                     jice_next_list(has_segs & 3'b011, 32'(cur_q) + 1);
  assign list_more = (ListCntWidth'(ent_q) + 1'b1 < cnt[cur_q]);

  assign res_valid_o = (state_q == EM_RES) && slot_valid_i;
  assign res_o       = slot_res_i;
  assign res_fire    = res_valid_o && res_ready_i;

  assign seg          = fresh_q ? rd_data_i : seg_q;
  assign rseg_valid_o = (state_q == EM_PUSH) && (cur_q != LIST_OUT);
  assign wseg_valid_o = (state_q == EM_PUSH) && (cur_q == LIST_OUT);
  assign rseg_o.addr  = seg.ptr;
  assign rseg_o.len   = seg.len;
  assign wseg_o.addr  = seg.ptr;
  assign wseg_o.len   = seg.len;
  assign seg_fire     = (rseg_valid_o && rseg_ready_i) || (wseg_valid_o && wseg_ready_i);

  always_comb begin
    state_d = state_q;
    cur_d   = cur_q;
    ent_d   = ent_q;
    fresh_d = 1'b0;
    rd_en_o = 1'b0;
    free_o  = 1'b0;
    unique case (state_q)
      EM_RES: begin
        if (res_fire) begin
          if (first_sel.found) begin
            cur_d   = first_sel.list;
            ent_d   = '0;
            state_d = EM_RD;
          end else begin
            free_o = 1'b1;
          end
        end
      end
      EM_RD: begin
        rd_en_o = 1'b1;
        fresh_d = 1'b1;
        state_d = EM_PUSH;
      end
      EM_PUSH: begin
        if (seg_fire) begin
          if (list_more) begin
            ent_d   = ent_q + 1'b1;
            rd_en_o = 1'b1;
            fresh_d = 1'b1;
          end else if (next_sel.found) begin
            cur_d   = next_sel.list;
            ent_d   = '0;
            rd_en_o = 1'b1;
            fresh_d = 1'b1;
          end else begin
            free_o  = 1'b1;
            state_d = EM_RES;
          end
        end
      end
      default: state_d = EM_RES;
    endcase
  end

  // The read of the next entry uses the list and entry being loaded
  assign rd_list_o = cur_d;
  assign rd_ent_o  = ent_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EM_RES;
      cur_q   <= LIST_OUT;
      ent_q   <= '0;
      fresh_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cur_q   <= cur_d;
      ent_q   <= ent_d;
      fresh_q <= fresh_d;
    end
  end

  // Datapath: the entry presented, taken from the buffer output in its first cycle
  logic seg_clk;

  jice_clk_gate u_seg_cg (
    .clk_i    (clk_i),
    .en_i     (fresh_q),
    .test_en_i(test_en_i),
    .clk_o    (seg_clk)
  );

  always_ff @(posedge seg_clk) begin
    seg_q <= rd_data_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(StateLegal_A, state_q <= EM_PUSH)
  `JICE_ASSERT(ResHold_A, res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o))
  `JICE_ASSERT(RsegHold_A, rseg_valid_o && !rseg_ready_i |=> rseg_valid_o && $stable(rseg_o))
  `JICE_ASSERT(WsegHold_A, wseg_valid_o && !wseg_ready_i |=> wseg_valid_o && $stable(wseg_o))
  `JICE_ASSERT(SegOneHot_A, !(rseg_valid_o && wseg_valid_o))
  // Only entries the walk checked are emitted, of a job with ST_OK, with a usable length
  `JICE_ASSERT(EmitCounted_A,
               (state_q != EM_PUSH) || (has_segs[cur_q] && (ListCntWidth'(ent_q) < cnt[cur_q])))
  `JICE_ASSERT(SegLen_A, !(rseg_valid_o || wseg_valid_o) || (seg.len != '0))
  `JICE_ASSERT(SlotHeld_A, (state_q == EM_RES) || slot_valid_i)

endmodule : jice_sched_list_emit
