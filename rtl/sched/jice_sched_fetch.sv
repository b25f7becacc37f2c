// Scheduler queue state, descriptor prefetch and WRR queue selection.
// Per queue five free-running indices: req (descriptors requested), land (descriptors whose last
// word has arrived), take (descriptors handed to decode, reported as CONS), rec (completion record
// writes requested by the write DMA: the register file's bound for PROD) and cpl (record writes
// acknowledged, reported as CPL); cpl <= rec <= take. The prefetch buffer slot of index i is
// i mod PrefetchDepth; req - take never exceeds PrefetchDepth, so a read is requested only for
// free slots (space reserved before the request): RD_DESC read data is accepted on every cycle.
// Fetch: a registered count per queue (ready one cycle after the state it is computed from; the
// picked queue is blocked for the following cycle so a stale count is never used) gives the
// descriptors to read: every free slot, up to PrefetchDepth, never across the ring end; as soon
// as one frees while the queue's WRR credit exceeds the descriptors it holds (or no other queue
// has work), else once the read takes half the buffer or all that is available.
// Latency: a round-robin pick loads the request register; the address add follows in the next
// cycle into a two-entry request FIFO.
// Pop: jice_sched_wrr over queues with a landed descriptor (credit rounds; a queue whose
// descriptors are still in flight keeps its credit); an accepted grant hands {queue, index, slot,
// error, completion address parts} to decode and advances take.
// Flush (queue disabled): waits for the queue's outstanding reads and jobs, then sets req, land,
// take, rec and cpl to PROD, which drops the prefetched descriptors, and sets FLUSHED.
// Handshakes: valid/ready on req and pop; read data, record requests, completions always taken.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_sched_types.svh"
module jice_sched_fetch
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_sched_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_rd_data_t = `JICE_RD_DATA_T(Cfg),
  localparam type jice_cpl_evt_t = `JICE_CPL_EVT_T(Cfg),
  localparam type jice_sched_pop_t = `JICE_SCHED_POP_T(Cfg),
  localparam int unsigned DataWidth = Cfg.DataWidth,
  localparam int unsigned DataBytes = jice_data_bytes(Cfg),
  localparam int unsigned BeatCntWidth = jice_beat_cnt_width(Cfg),
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg),
  localparam int unsigned PrefetchDepth = Cfg.PrefetchDepth,
  localparam int unsigned SlotWidth = jice_sched_slot_width(Cfg.PrefetchDepth),
  localparam int unsigned PfCntWidth = $clog2(PrefetchDepth + 1),
  localparam int unsigned DescBeats = jice_sched_desc_beats(Cfg.DataWidth),
  localparam int unsigned DescBeatWidth = $clog2(DescBeats),
  // Prefetch buffer address {queue, slot, beat}
  localparam int unsigned PfRamAddrWidth = QueueWidth + SlotWidth + DescBeatWidth
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      test_en_i,  // opens the clock gates for scan
  // configuration and status
  input  logic                      global_enable_i,
  input  jice_qcfg_t                qcfg_i   [NumQueues],
  input  logic [IdxWidth-1:0]       qprod_i  [NumQueues],
  input  logic                      qflush_i [NumQueues],
  output jice_qstat_t               qstat_o  [NumQueues],
  // descriptor read requests
  output logic                      req_valid_o,
  input  logic                      req_ready_i,
  output jice_rd_req_t              req_o,
  // descriptor read data (client RD_DESC), always accepted
  input  logic                      data_valid_i,
  input  jice_rd_data_t             data_i,
  // prefetch buffer write port
  output logic                      pf_wr_en_o,
  output logic [PfRamAddrWidth-1:0] pf_wr_addr_o,
  output logic [DataWidth-1:0]      pf_wr_data_o,
  // descriptor hand-over to decode
  output logic                      pop_valid_o,
  input  logic                      pop_ready_i,
  output jice_sched_pop_t           pop_o,
  // completion events, always accepted
  input  logic                      cpl_evt_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // status fields are for the register file
  input  jice_cpl_evt_t             cpl_evt_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // completion record write requests (queue of each), always accepted
  input  logic                      rec_req_valid_i,
  input  logic [QueueWidth-1:0]     rec_req_qid_i,
  // no read outstanding, no job in flight, nothing to hand over
  output logic                      idle_o
);

  `JICE_STATIC_ASSERT(PrefetchPow2_A, PrefetchDepth inside {1, 2, 4},
                      "Cfg.PrefetchDepth must be 1, 2 or 4")
  `JICE_STATIC_ASSERT(NumQueuesRange_A, NumQueues >= 1 && NumQueues <= 8,
                      "Cfg.NumQueues must be 1..8")
  `JICE_STATIC_ASSERT(DataWidthLegal_A, DataWidth inside {64, 128},
                      "Cfg.DataWidth must be 64 or 128")
  `JICE_STATIC_ASSERT(UserWidth_A, UserWidth >= QueueWidth,
                      "the read user field must hold a queue of Cfg.NumQueues")

  // Slot of descriptor index idx in the prefetch buffer of its queue
  function automatic logic [SlotWidth-1:0] jice_pf_slot(logic [SlotWidth-1:0] idx_low);
    return (PrefetchDepth > 1) ? idx_low : '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------------------------
  logic [IdxWidth-1:0]      req_idx_d    [NumQueues];
  logic [IdxWidth-1:0]      req_idx_q    [NumQueues];
  logic [IdxWidth-1:0]      land_idx_d   [NumQueues];
  logic [IdxWidth-1:0]      land_idx_q   [NumQueues];
  logic [IdxWidth-1:0]      take_idx_d   [NumQueues];
  logic [IdxWidth-1:0]      take_idx_q   [NumQueues];
  logic [IdxWidth-1:0]      rec_idx_d    [NumQueues];
  logic [IdxWidth-1:0]      rec_idx_q    [NumQueues];
  logic [IdxWidth-1:0]      cpl_idx_d    [NumQueues];
  logic [IdxWidth-1:0]      cpl_idx_q    [NumQueues];
  logic [PrefetchDepth-1:0] slot_err_d   [NumQueues];
  logic [PrefetchDepth-1:0] slot_err_q   [NumQueues];
  logic [PfCntWidth-1:0]    fcnt_d       [NumQueues];  // descriptors to fetch, registered
  logic [PfCntWidth-1:0]    fcnt_q       [NumQueues];
  logic                     flush_pend_d [NumQueues];
  logic                     flush_pend_q [NumQueues];
  logic                     flushed_d    [NumQueues];
  logic                     flushed_q    [NumQueues];
  logic                     blk_d        [NumQueues];  // index changed last cycle: fcnt stale
  logic                     blk_q        [NumQueues];

  logic [NumQueues-1:0]     flush_end;
  logic [NumQueues-1:0]     popable;     // a landed descriptor may be handed over
  logic [NumQueues-1:0]     has_work;    // a descriptor of the ring is not yet handed over
  logic [WrrWeightWidth-1:0] credit [NumQueues];  // WRR credit left in the round

  // ---------------------------------------------------------------------------------------------
  // Fetch count per queue (registered)
  // ---------------------------------------------------------------------------------------------
  localparam logic [PfCntWidth-1:0] PfMax = PfCntWidth'(PrefetchDepth);
  localparam logic [PfCntWidth-1:0] PfHalf = PfCntWidth'((PrefetchDepth + 1) / 2);

  function automatic logic [PfCntWidth-1:0] min2(logic [PfCntWidth-1:0] a,
                                                 logic [PfCntWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // A refill is due at once when the queue's credit in the WRR round exceeds the descriptors it
  // holds (prefetched or in flight), so that a queue in its turn never waits the full read
  // latency, or when no other queue has work (its next turn follows at once). Otherwise it
  // waits until one read takes half the buffer or all that is available: one-descriptor reads
  // cost read bursts that the cycle budget of short jobs does not have, and a refill that waits
  // for the whole buffer lets the queue run dry and hold up the WRR round.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic [IdxWidth-1:0]      avail;
      logic [PfCntWidth-1:0]    avail_c;
      logic [PfCntWidth-1:0]    used;
      logic [PfCntWidth-1:0]    free;
      logic [RingMaskWidth-1:0] to_end;  // slots after req_idx up to the ring end
      logic [PfCntWidth-1:0]    wrap_c;
      logic [PfCntWidth-1:0]    count;
      logic                     urgent;
      logic                     batch;
      avail   = qprod_i[q] - req_idx_q[q];
      avail_c = (avail >= IdxWidth'(PrefetchDepth)) ? PfMax : PfCntWidth'(avail);
      used    = PfCntWidth'(req_idx_q[q] - take_idx_q[q]);
      free    = PfMax - used;
      to_end  = ~req_idx_q[q][RingMaskWidth-1:0] & jice_ring_mask(qcfg_i[q].ring_log2);
      wrap_c  = (to_end >= RingMaskWidth'(PrefetchDepth - 1)) ? PfMax :
                PfCntWidth'(to_end) + PfCntWidth'(1);
      // zero when nothing is available or no slot is free (to_end is at least one slot)
      count   = min2(min2(avail_c, wrap_c), free);
      urgent  = (credit[q] > WrrWeightWidth'(used)) || ((has_work & ~(NumQueues'(1) << q)) == '0);
      batch   = (free >= min2(min2(avail_c, wrap_c), PfHalf));
      fcnt_d[q] = (urgent || batch) ? count : '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Round-robin pick of the next queue to fetch for, and the request register
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0]     fetch_elig;
  logic                     pick_valid;
  logic [QueueWidth-1:0]    pick_idx;
  logic [QueueWidth-1:0] rr_d;
  logic [QueueWidth-1:0] rr_q;
  logic                     f_load;
  logic                     f_fire;
  logic f_valid_d;
  logic f_valid_q;
  logic [QueueWidth-1:0] f_qid_d;
  logic [QueueWidth-1:0] f_qid_q;
  logic [PfCntWidth-1:0] f_cnt_d;
  logic [PfCntWidth-1:0] f_cnt_q;
  logic [AddrWidth-1:0] f_dbase_d;
  logic [AddrWidth-1:0] f_dbase_q;
  logic [RingMaskWidth-1:0] f_slot_d;  // ring slot of the first descriptor
  logic [RingMaskWidth-1:0] f_slot_q;
  jice_rd_req_t             f_req;
  logic                     rq_in_ready;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      fetch_elig[q] = (fcnt_q[q] != '0) && qcfg_i[q].enable && global_enable_i &&
                      !flush_pend_q[q] && !qflush_i[q] && !blk_q[q];
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = rr_q;
    for (int unsigned k = 0; k < NumQueues; k++) begin
      logic [QueueWidth:0] i;
      i = {1'b0, rr_q} + (QueueWidth + 1)'(k);
      if (i >= (QueueWidth + 1)'(NumQueues)) begin
        i = i - (QueueWidth + 1)'(NumQueues);
      end
      if (!pick_valid && fetch_elig[i[QueueWidth-1:0]]) begin
        pick_valid = 1'b1;
        pick_idx   = i[QueueWidth-1:0];
      end
    end
  end

  assign f_fire    = f_valid_q && rq_in_ready;
  assign f_qid_d   = pick_idx;
  assign f_cnt_d   = fcnt_q[pick_idx];
  assign f_dbase_d = qcfg_i[pick_idx].dbase;
  assign f_slot_d  = req_idx_q[pick_idx][RingMaskWidth-1:0] &
                     jice_ring_mask(qcfg_i[pick_idx].ring_log2);
  assign f_load = pick_valid && (!f_valid_q || f_fire);

  always_comb begin
    f_valid_d = f_valid_q;
    rr_d      = rr_q;
    if (f_fire) begin
      f_valid_d = 1'b0;
    end
    if (f_load) begin
      f_valid_d = 1'b1;
      rr_d      = (32'(pick_idx) == NumQueues - 1) ? '0 : pick_idx + 1'b1;
    end
  end

  // Request: address add from the request register into the request FIFO
  always_comb begin
    f_req        = '0;
    f_req.addr   = f_dbase_q + AddrWidth'({f_slot_q, 6'b0});
    f_req.len    = LenWidth'({f_cnt_q, 6'b0});
    f_req.client = RD_DESC;
    f_req.user   = UserWidth'(f_qid_q);
    f_req.qid    = 3'(f_qid_q);
    f_req.last   = 1'b1;
  end

  jice_fifo #(
    .T    (jice_rd_req_t),
    .Depth(2)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (f_valid_q),
    .in_ready_o (rq_in_ready),
    .in_data_i  (f_req),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_ready_i),
    .out_data_o (req_o),
    /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------------------------
  // Read data landing: words of one descriptor are consecutive in the read stream
  // ---------------------------------------------------------------------------------------------
  logic [QueueWidth-1:0]    dq;
  logic [SlotWidth-1:0]     dslot;
  logic [DescBeatWidth-1:0] beat_d;
  logic [DescBeatWidth-1:0] beat_q;
  logic beat_err_d;
  logic beat_err_q;
  logic land_last;

  assign dq        = data_i.user[QueueWidth-1:0];
  assign dslot     = jice_pf_slot(land_idx_q[dq][SlotWidth-1:0]);
  assign land_last = data_valid_i && (beat_q == DescBeatWidth'(DescBeats - 1));

  assign pf_wr_en_o   = data_valid_i;
  assign pf_wr_addr_o = {dq, dslot, beat_q};
  assign pf_wr_data_o = data_i.data;

  always_comb begin
    beat_d     = beat_q;
    beat_err_d = beat_err_q;
    if (data_valid_i) begin
      beat_d     = land_last ? '0 : beat_q + 1'b1;
      beat_err_d = land_last ? 1'b0 : (beat_err_q || data_i.err);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pop: weighted round robin over queues with a landed descriptor
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0]  gnt;
  logic [QueueWidth-1:0] gnt_idx;
  logic                  gnt_valid;
  logic                  pop_fire;
  logic [WrrWeightWidth-1:0] weight [NumQueues];
  logic                  q_active [NumQueues];  // enabled, engine enabled, no flush

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      q_active[q] = qcfg_i[q].enable && global_enable_i && !flush_pend_q[q] && !qflush_i[q];
      popable[q]  = (land_idx_q[q] != take_idx_q[q]) && q_active[q];
      has_work[q] = ((qprod_i[q] != take_idx_q[q]) || popable[q]) && q_active[q];
      weight[q]   = qcfg_i[q].weight;
    end
  end

  jice_sched_wrr #(
    .N(NumQueues)
  ) u_wrr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .landed_i    (popable),
    .work_i      (has_work),
    .weight_i    (weight),
    .gnt_o       (gnt),
    .gnt_idx_o   (gnt_idx),
    .gnt_valid_o (gnt_valid),
    .gnt_accept_i(pop_fire),
    .credit_o    (credit)
  );

  assign pop_valid_o = gnt_valid;
  assign pop_fire    = gnt_valid && pop_ready_i;

  always_comb begin
    logic [SlotWidth-1:0] slot;
    slot           = jice_pf_slot(take_idx_q[gnt_idx][SlotWidth-1:0]);
    pop_o          = '0;
    pop_o.qid      = gnt_idx;
    pop_o.idx      = take_idx_q[gnt_idx];
    pop_o.slot     = slot;
    pop_o.err      = slot_err_q[gnt_idx][slot];
    pop_o.cbase    = qcfg_i[gnt_idx].cbase;
    pop_o.cpl_offs = {take_idx_q[gnt_idx][RingMaskWidth-1:0] &
                      jice_ring_mask(qcfg_i[gnt_idx].ring_log2), 4'b0};
  end

  // ---------------------------------------------------------------------------------------------
  // Index and flush next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      req_idx_d[q]    = req_idx_q[q];
      land_idx_d[q]   = land_idx_q[q];
      take_idx_d[q]   = take_idx_q[q];
      rec_idx_d[q]    = rec_idx_q[q];
      cpl_idx_d[q]    = cpl_idx_q[q];
      slot_err_d[q]   = slot_err_q[q];
      flush_end[q]    = flush_pend_q[q] && (land_idx_q[q] == req_idx_q[q]) &&
                        (take_idx_q[q] == cpl_idx_q[q]);
      flush_pend_d[q] = (flush_pend_q[q] || qflush_i[q]) && !flush_end[q];
      flushed_d[q]    = flushed_q[q];
      blk_d[q]        = flush_end[q] || (f_load && (pick_idx == QueueWidth'(q)));

      if (f_load && (pick_idx == QueueWidth'(q))) begin
        req_idx_d[q] = req_idx_q[q] + IdxWidth'(fcnt_q[q]);
      end
      if (land_last && (dq == QueueWidth'(q))) begin
        land_idx_d[q]        = land_idx_q[q] + 1'b1;
        slot_err_d[q][dslot] = beat_err_q || data_i.err;
      end
      if (pop_fire && (gnt_idx == QueueWidth'(q))) begin
        take_idx_d[q] = take_idx_q[q] + 1'b1;
      end
      if (rec_req_valid_i && (rec_req_qid_i == QueueWidth'(q))) begin
        rec_idx_d[q] = rec_idx_q[q] + 1'b1;
      end
      if (cpl_evt_valid_i && (cpl_evt_i.qid == QueueWidth'(q))) begin
        cpl_idx_d[q] = cpl_idx_q[q] + 1'b1;
      end

      // Nothing else can move the indices of a queue at its flush end (asserted below)
      if (flush_end[q]) begin
        req_idx_d[q]  = qprod_i[q];
        land_idx_d[q] = qprod_i[q];
        take_idx_d[q] = qprod_i[q];
        rec_idx_d[q]  = qprod_i[q];
        cpl_idx_d[q]  = qprod_i[q];
        flushed_d[q]  = 1'b1;
      end else if (qcfg_i[q].enable || qflush_i[q]) begin
        flushed_d[q] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  logic idle_d;
  logic idle_q;

  always_comb begin
    idle_d = !f_valid_q;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      qstat_o[q].cons    = take_idx_q[q];
      qstat_o[q].rec     = rec_idx_q[q];
      qstat_o[q].cpl     = cpl_idx_q[q];
      qstat_o[q].busy    = (req_idx_q[q] != take_idx_q[q]) || (take_idx_q[q] != cpl_idx_q[q]) ||
                           flush_pend_q[q];
      qstat_o[q].flushed = flushed_q[q];
      qstat_o[q].flushing = flush_pend_q[q];
      if ((land_idx_q[q] != req_idx_q[q]) || (take_idx_q[q] != cpl_idx_q[q]) || popable[q] ||
          flush_pend_q[q]) begin
        idle_d = 1'b0;
      end
    end
  end

  assign idle_o = idle_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        req_idx_q[q]    <= '0;
        land_idx_q[q]   <= '0;
        take_idx_q[q]   <= '0;
        rec_idx_q[q]    <= '0;
        cpl_idx_q[q]    <= '0;
        slot_err_q[q]   <= '0;
        fcnt_q[q]       <= '0;
        flush_pend_q[q] <= 1'b0;
        flushed_q[q]    <= 1'b0;
        blk_q[q]        <= 1'b0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        req_idx_q[q]    <= req_idx_d[q];
        land_idx_q[q]   <= land_idx_d[q];
        take_idx_q[q]   <= take_idx_d[q];
        rec_idx_q[q]    <= rec_idx_d[q];
        cpl_idx_q[q]    <= cpl_idx_d[q];
        slot_err_q[q]   <= slot_err_d[q];
        fcnt_q[q]       <= fcnt_d[q];
        flush_pend_q[q] <= flush_pend_d[q];
        flushed_q[q]    <= flushed_d[q];
        blk_q[q]        <= blk_d[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q       <= '0;
      f_valid_q  <= 1'b0;
      beat_q     <= '0;
      beat_err_q <= 1'b0;
      idle_q     <= 1'b1;
    end else begin
      rr_q       <= rr_d;
      f_valid_q  <= f_valid_d;
      beat_q     <= beat_d;
      beat_err_q <= beat_err_d;
      idle_q     <= idle_d;
    end
  end

  // Request register: datapath, loaded with the pick
  // Fetch request fields (queue, count, ring base address, ring slot), clocked only when a
  // request loads
  logic f_clk;

  jice_clk_gate u_f_cg (
    .clk_i    (clk_i),
    .en_i     (f_load),
    .test_en_i(test_en_i),
    .clk_o    (f_clk)
  );

  always_ff @(posedge f_clk) begin
    f_qid_q   <= f_qid_d;
    f_cnt_q   <= f_cnt_d;
    f_dbase_q <= f_dbase_d;
    f_slot_q  <= f_slot_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(ReqHold_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `JICE_ASSERT(PickElig_A, !pick_valid || fetch_elig[pick_idx])
  `JICE_ASSERT(FetchCount_A, !f_valid_q || ((f_cnt_q != '0) && (f_cnt_q <= PfMax)))
`ifndef JICE_NO_ASSERT
  logic data_legal;
  assign data_legal = (data_i.client == RD_DESC) && (data_i.nbytes == BeatCntWidth'(DataBytes)) &&
                      (32'(dq) < NumQueues);
`endif
  `JICE_ASSERT(DataClient_A, !data_valid_i || data_legal)
  `JICE_ASSERT(DataExpected_A, !data_valid_i || (land_idx_q[dq] != req_idx_q[dq]))
  `JICE_ASSERT(DataLastAtDescEnd_A, !(data_valid_i && data_i.last) || land_last)
  `JICE_ASSERT(GntOneHot_A, $onehot0(gnt))
  `JICE_ASSERT(PopLanded_A, !pop_fire || (land_idx_q[gnt_idx] != take_idx_q[gnt_idx]))
  `JICE_ASSERT(CplQueueLegal_A, !cpl_evt_valid_i || (32'(cpl_evt_i.qid) < NumQueues))
  `JICE_ASSERT(CplInFlight_A,
               !cpl_evt_valid_i || (take_idx_q[cpl_evt_i.qid] != cpl_idx_q[cpl_evt_i.qid]))
  `JICE_ASSERT(CplInOrder_A, !cpl_evt_valid_i || (cpl_evt_i.idx == cpl_idx_q[cpl_evt_i.qid]))
  `JICE_ASSERT(RecQueueLegal_A, !rec_req_valid_i || (32'(rec_req_qid_i) < NumQueues))
  // A record is requested only for a job taken, and acknowledged only after its request
  `JICE_ASSERT(RecInFlight_A,
               !rec_req_valid_i || (take_idx_q[rec_req_qid_i] != rec_idx_q[rec_req_qid_i]))
  `JICE_ASSERT(CplAfterRec_A,
               !cpl_evt_valid_i || (rec_idx_q[cpl_evt_i.qid] != cpl_idx_q[cpl_evt_i.qid]))
  for (genvar q = 0; q < NumQueues; q++) begin : g_chk
    // Credit: descriptors requested and not taken never exceed the prefetch buffer
    `JICE_ASSERT(PfCredit_A, (req_idx_q[q] - take_idx_q[q]) <= IdxWidth'(PrefetchDepth))
    `JICE_ASSERT(LandBehindReq_A, (land_idx_q[q] - take_idx_q[q]) <= (req_idx_q[q] - take_idx_q[q]))
    // cpl <= rec <= take, modulo 2^16
    `JICE_ASSERT(RecBetweenCplTake_A,
                 (rec_idx_q[q] - cpl_idx_q[q]) <= (take_idx_q[q] - cpl_idx_q[q]))
    `JICE_ASSERT(FlushDisabled_A, !qflush_i[q] || !qcfg_i[q].enable)
    `JICE_ASSERT(FlushEndQuiet_A,
                 !flush_end[q] || !((f_load && (pick_idx == QueueWidth'(q))) ||
                 (land_last && (dq == QueueWidth'(q))) ||
                 (pop_fire && (gnt_idx == QueueWidth'(q))) ||
                 (rec_req_valid_i && (rec_req_qid_i == QueueWidth'(q))) ||
                 (cpl_evt_valid_i && (cpl_evt_i.qid == QueueWidth'(q)))))
  end

endmodule : jice_sched_fetch
