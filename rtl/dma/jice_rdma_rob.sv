// Read DMA AR issue and reorder buffer: issues burst commands on AR with one ID per burst slot,
// writes R beats of any ID order into the reorder buffer at the position reserved for them and
// drains the beats in request order to the packer.
//
// Allocation: a command is issued when an ARID and a burst slot are free and the free-beat
// credit covers its beats; it takes the lowest free ARID, the next slot and the next len+1
// buffer positions, slots and positions in circular order. Slots and positions free in the same
// order (the head burst drains first), so neither needs a free list. An ARID is free again as
// soon as its burst's last beat has arrived; there are twice as many slots as IDs. The buffer
// holds Cfg.RobBeats beats, raised to MaxBursts full bursts. R is always ready: every beat has
// its position reserved; a beat whose ID has no burst waiting (AR accepted, beats due) is
// dropped and pulses stale_rsp_o. Drain: the head burst's next beat is read as soon as the head
// slot has received it; the slot is freed after its last beat is read.
// Latency: command to AR valid 1 cycle (spill register); R beat to ROB write 1 cycle (input
// register); write to read 1 cycle; read to beat_o 2 cycles (RAM read, beat FIFO).
// Handshakes: cmd, ar, beat are valid/ready; r_ready_o is constant 1.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
`include "jice_rdma_types.svh"
module jice_rdma_rob
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_axi_r_t = `JICE_AXI_R_T(Cfg),
  localparam type jice_rdma_burst_t = `JICE_RDMA_BURST_T(Cfg),
  localparam type jice_rdma_cmd_t = `JICE_RDMA_CMD_T(jice_rdma_burst_t),
  localparam type jice_rdma_beat_t = `JICE_RDMA_BEAT_T(Cfg)
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            test_en_i,  // opens the clock gates for scan
  // Burst commands from the splitter (command FIFO)
  input  logic            cmd_valid_i,
  output logic            cmd_ready_o,
  input  jice_rdma_cmd_t  cmd_i,
  // AXI4 read address channel
  output logic            ar_valid_o,
  input  logic            ar_ready_i,
  output jice_axi_ax_t    ar_o,
  // AXI4 read data channel
  input  logic            r_valid_i,
  output logic            r_ready_o,
  input  jice_axi_r_t     r_i,
  // Beats in request order to the packer
  output logic            beat_valid_o,
  input  logic            beat_ready_i,
  output jice_rdma_beat_t beat_o,
  // One pulse per dropped R beat: no burst of its ID waits for beats (registered)
  output logic            stale_rsp_o,
  // No burst allocated and no beat buffered
  output logic            idle_o
);

  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned BeatOffWidth = jice_dma_beat_off_width(Cfg);
  localparam logic [2:0] AxiSizeBeat = 3'(BeatOffWidth);
  // Outstanding bursts on the bus, one ARID each, and the reorder buffer depth in beats
  localparam int unsigned MaxBursts = Cfg.MaxReadBursts;
  // The buffer holds at least MaxBursts bursts of AxiMaxBurstBeats, so that the beat credit
  // never holds the bus below MaxBursts outstanding bursts (the next power of two, for the
  // circular positions); Cfg.RobBeats is the least depth
  localparam int unsigned BurstsBeats = MaxBursts * AxiMaxBurstBeats;
  localparam int unsigned BurstsDepth = 1 << $clog2(BurstsBeats);
  localparam int unsigned RobDepth = (Cfg.RobBeats > BurstsDepth) ? Cfg.RobBeats : BurstsDepth;
  // Burst slots: bursts issued and not yet drained (twice the outstanding reads on the bus)
  localparam int unsigned Slots = 2 * MaxBursts;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned SlotCntWidth = $clog2(Slots + 1);
  localparam int unsigned IdxWidthId = (MaxBursts > 1) ? $clog2(MaxBursts) : 1;
  localparam int unsigned RobAddrWidth = $clog2(RobDepth);
  localparam int unsigned RobCntWidth = $clog2(RobDepth + 1);
  localparam int unsigned RecvWidth = $clog2(AxiMaxBurstBeats + 1);
  // Beat FIFO behind the RAM: one entry for the read in flight, two to cover the ready path
  localparam int unsigned BeatFifoDepth = 3;
  localparam int unsigned BeatCntFWidth = $clog2(BeatFifoDepth + 1);

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Slots - 1);

  `JICE_STATIC_ASSERT(MaxBurstsRange_A, (MaxBursts >= 1) && (MaxBursts <= 16),
                      "Cfg.MaxReadBursts must be 1..16")
  `JICE_STATIC_ASSERT(MaxBurstsId_A, MaxBursts <= (1 << IdWidth),
                      "Cfg.MaxReadBursts needs more IDs than IdWidth gives")
  `JICE_STATIC_ASSERT(
    RobBeatsPow2_A, (Cfg.RobBeats >= AxiMaxBurstBeats) && (Cfg.RobBeats == (1 << $clog2
    (Cfg.RobBeats))), "Cfg.RobBeats must be a power of two of at least one maximum burst (16)")
  `JICE_STATIC_ASSERT(RobDepthCovers_A,
                      (RobDepth >= BurstsBeats) && (RobDepth == (1 << RobAddrWidth)),
                      "reorder buffer depth below Cfg.MaxReadBursts full bursts")
  `JICE_STATIC_ASSERT(DataWidthLegal_A, (Cfg.DataWidth == 64) || (Cfg.DataWidth == 128),
                      "Cfg.DataWidth must be 64 or 128")

  function automatic logic [SlotWidth-1:0] next_slot(logic [SlotWidth-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + SlotWidth'(1);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Declarations
  // -------------------------------------------------------------------------------------------
  // Allocation
  logic                    alloc;
  logic                    slot_free;
  logic                    rob_fit;
  logic                    ar_in_ready;
  jice_axi_ax_t            ar_in;
  logic [SlotWidth-1:0]    tail_d;                   // slot of the next allocation
  logic [SlotWidth-1:0]    tail_q;
  logic [RobAddrWidth-1:0] alloc_ptr_d;              // first position of the next allocation
  logic [RobAddrWidth-1:0] alloc_ptr_q;
  logic [SlotCntWidth-1:0] out_cnt_d;                // slots allocated and not yet drained
  logic [SlotCntWidth-1:0] out_cnt_q;
  // Bus IDs
  logic [MaxBursts-1:0]    id_busy_d;                // ID has a burst with beats to receive
  logic [MaxBursts-1:0]    id_busy_q;
  logic [MaxBursts-1:0]    id_wait_d;                // ...and its AR has been accepted
  logic [MaxBursts-1:0]    id_wait_q;
  logic                    ar_take;                  // AR handshake
  logic [IdxWidthId-1:0]   ar_idx;                   // ID of that AR
  logic [SlotWidth-1:0]    id_slot_q [MaxBursts];    // slot of the ID's burst
  logic [IdxWidthId-1:0]   id_new;                   // lowest free ID
  logic                    id_free;
  logic [IdxWidthId-1:0]   r_id;
  logic                    r_last_beat;
  logic [RobCntWidth-1:0]  rob_free_d;               // free-beat credit
  logic [RobCntWidth-1:0]  rob_free_q;
  logic [RobCntWidth-1:0]  alloc_beats;
  logic [RobAddrWidth-1:0] rob_used_settled;         // used credit less the returning read
  // Slot table
  logic [RobAddrWidth-1:0] slot_base_q [Slots];      // position of the slot's first beat
  jice_rdma_burst_t        slot_burst_q [Slots];
  logic [RecvWidth-1:0]    recv_d [Slots];           // beats received
  logic [RecvWidth-1:0]    recv_q [Slots];
  logic [Slots-1:0]        rx_open_d;                // allocated, beats still to receive
  logic [Slots-1:0]        rx_open_q;
  logic [Slots-1:0]        slot_alloc;               // one-hot: slot taken this cycle
  logic [Slots-1:0]        slot_rx;                  // one-hot: slot receives a beat
  // R input register and ROB write
  logic                    r_valid_q;
  jice_axi_r_t             r_q;
  logic [SlotWidth-1:0]    r_slot;
  logic                    r_id_ok;
  logic                    r_hit;
  logic                    r_stale;                  // R beat with no burst waiting: dropped
  logic                    stale_q;
  logic [RobAddrWidth-1:0] id_wr_ptr_q [MaxBursts];  // position of the ID's next beat
  logic [RobAddrWidth-1:0] wr_addr;
  logic [DataWidth-1:0]    wr_data;
  logic                    wr_err;
  // Drain
  logic [SlotWidth-1:0]    head_d;                   // slot being drained
  logic [SlotWidth-1:0]    head_q;
  logic [3:0]              hbeat_d;                  // next beat of the head burst
  logic [3:0]              hbeat_q;
  logic [RobAddrWidth-1:0] rd_ptr_d;                 // position of that beat
  logic [RobAddrWidth-1:0] rd_ptr_q;
  jice_rdma_burst_t        head_burst;
  logic                    head_present;
  logic                    head_last_beat;
  logic                    fifo_credit;
  logic                    rd_issue;
  logic                    release_slot;
  logic                    rd_pend_q;                // RAM read in flight
  jice_rdma_beat_t         rd_meta_d;                // beat attributes of that read
  jice_rdma_beat_t         rd_meta_q;
  logic [DataWidth-1:0]    rd_data;
  logic                    rd_err;
  jice_rdma_beat_t         fifo_in;
  logic                    fifo_in_ready;
  logic [BeatCntFWidth-1:0] fifo_count;

  // -------------------------------------------------------------------------------------------
  // Allocation and AR issue
  // -------------------------------------------------------------------------------------------
  assign slot_free   = (out_cnt_q != SlotCntWidth'(Slots));
  assign rob_fit     = (rob_free_q > RobCntWidth'(cmd_i.burst.len_m1));
  assign cmd_ready_o = slot_free && id_free && rob_fit && ar_in_ready;
  assign alloc       = cmd_valid_i && cmd_ready_o;
  assign alloc_beats = alloc ? RobCntWidth'(cmd_i.burst.len_m1) + RobCntWidth'(1) : '0;

  always_comb begin
    ar_in       = '0;
    ar_in.id    = IdWidth'(id_new);
    ar_in.addr  = cmd_i.addr;
    ar_in.len   = AxiLenWidth'(cmd_i.burst.len_m1);
    ar_in.size  = AxiSizeBeat;
    ar_in.burst = AxiBurstIncr;
    ar_in.prot  = cmd_i.prot;
  end

  jice_spill_reg #(
    .T(jice_axi_ax_t)
  ) u_ar_spill (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .clear_i    (1'b0),
    .in_valid_i (alloc),
    .in_ready_o (ar_in_ready),
    .in_data_i  (ar_in),
    .out_valid_o(ar_valid_o),
    .out_ready_i(ar_ready_i),
    .out_data_o (ar_o)
  );

  always_comb begin
    tail_d      = tail_q;
    alloc_ptr_d = alloc_ptr_q;
    if (alloc) begin
      tail_d      = next_slot(tail_q);
      alloc_ptr_d = alloc_ptr_q + RobAddrWidth'(cmd_i.burst.len_m1) + RobAddrWidth'(1);
    end
  end

  // Credits: taken at allocation for the whole burst, returned one per beat read. The beat
  // credit returns a cycle after the read (rd_pend_q), which keeps the drain decision off the
  // credit adder; the position is free from the read on, so the delay only costs one cycle of
  // the credit loop.
  always_comb begin
    out_cnt_d  = out_cnt_q + SlotCntWidth'(alloc) - SlotCntWidth'(release_slot);
    rob_free_d = rob_free_q - alloc_beats + RobCntWidth'(rd_pend_q);
  end

  // -------------------------------------------------------------------------------------------
  // Bus IDs: the lowest free one at allocation, free again when its last beat arrives
  // -------------------------------------------------------------------------------------------
  always_comb begin
    id_new  = '0;
    id_free = 1'b0;
    for (int i = MaxBursts - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_new  = IdxWidthId'(i);
        id_free = 1'b1;
      end
    end
  end

  always_comb begin
    id_busy_d = id_busy_q;
    if (r_hit && r_last_beat) begin
      id_busy_d[r_id] = 1'b0;
    end
    if (alloc) begin
      id_busy_d[id_new] = 1'b1;
    end
  end

  // An ID waits for beats from its AR handshake on: a beat of a burst still in the AR spill
  // register cannot be a response to it (the last beat arrives after the handshake, so the
  // clear never meets the set of the same ID)
  assign ar_take = ar_valid_o && ar_ready_i;
  assign ar_idx  = ar_o.id[IdxWidthId-1:0];

  always_comb begin
    id_wait_d = id_wait_q;
    if (r_hit && r_last_beat) begin
      id_wait_d[r_id] = 1'b0;
    end
    if (ar_take) begin
      id_wait_d[ar_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      id_wait_q <= '0;
    end else begin
      id_busy_q <= id_busy_d;
      id_wait_q <= id_wait_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      id_slot_q[id_new] <= tail_q;
    end
  end

  // Write position of each ID's next beat: its burst's first position at allocation, one more on
  // every beat received. The buffer's write address is then a register behind the ID
  // multiplexer alone, rather than the slot's base plus its beat count behind the ID and the
  // slot multiplexers and an adder. An ID is allocated only while no burst of it waits for
  // beats (IdWaitBusy_A), so the two loads never meet on one ID.
  for (genvar i = 0; i < MaxBursts; i++) begin : g_id_ptr
    logic                    ptr_load;
    logic [RobAddrWidth-1:0] ptr_d;

    always_comb begin
      ptr_load = 1'b0;
      ptr_d    = id_wr_ptr_q[i] + RobAddrWidth'(1);
      if (alloc && (id_new == IdxWidthId'(i))) begin
        ptr_load = 1'b1;
        ptr_d    = alloc_ptr_q;
      end else if (r_hit && (r_id == IdxWidthId'(i))) begin
        ptr_load = 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ptr_load) begin
        id_wr_ptr_q[i] <= ptr_d;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // R input register and ROB write
  // -------------------------------------------------------------------------------------------
  assign r_ready_o = 1'b1;
  assign r_id      = r_q.id[IdxWidthId-1:0];
  assign r_slot    = id_slot_q[r_id];
  // A beat whose ID has no burst waiting for it (an ID outside the slot range, an ID whose burst
  // has all its beats, or a response to a burst issued before a reset of this engine) is
  // dropped, so that it cannot overwrite another burst's data, and counted on stale_rsp_o. It
  // is a violation of the integration rules and flagged by RStale_A. A waiting ID's slot
  // expects beats (IdSlotOpen_A), so r_id_ok alone decides.
  if (MaxBursts == (1 << IdWidth)) begin : g_id_all
    assign r_id_ok = id_wait_q[r_id];
  end else begin : g_id_range
    assign r_id_ok = (r_q.id < IdWidth'(MaxBursts)) && id_wait_q[r_id];
  end
  assign r_hit       = r_valid_q && r_id_ok;
  assign r_stale     = r_valid_q && !r_id_ok;
  assign r_last_beat = (recv_q[r_slot] == RecvWidth'(slot_burst_q[r_slot].len_m1));
  assign wr_addr   = id_wr_ptr_q[r_id];
  // An error beat delivers zeros, so that no other data leaks into the stream
  assign wr_err    = r_q.resp[1];
  assign wr_data   = wr_err ? '0 : r_q.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      stale_q   <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
      stale_q   <= r_stale;
    end
  end

  assign stale_rsp_o = stale_q;

  // R register (data, ID, response), clocked only for a beat on the bus
  logic r_clk;

  jice_clk_gate u_r_cg (
    .clk_i    (clk_i),
    .en_i     (r_valid_i),
    .test_en_i(test_en_i),
    .clk_o    (r_clk)
  );

  always_ff @(posedge r_clk) begin
    r_q <= r_i;
  end

  // -------------------------------------------------------------------------------------------
  // Slot table
  // -------------------------------------------------------------------------------------------
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assign slot_alloc[s] = alloc && (tail_q == SlotWidth'(s));
    assign slot_rx[s]    = r_hit && (r_slot == SlotWidth'(s));

    always_comb begin
      recv_d[s]    = recv_q[s];
      rx_open_d[s] = rx_open_q[s];
      if (slot_rx[s]) begin
        recv_d[s] = recv_q[s] + RecvWidth'(1);
        if (recv_q[s] == RecvWidth'(slot_burst_q[s].len_m1)) begin
          rx_open_d[s] = 1'b0;
        end
      end
      // A slot is allocated only after its previous burst has fully drained, so allocation
      // and reception never meet on one slot.
      if (slot_alloc[s]) begin
        recv_d[s]    = '0;
        rx_open_d[s] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recv_q[s]    <= '0;
        rx_open_q[s] <= 1'b0;
      end else begin
        recv_q[s]    <= recv_d[s];
        rx_open_q[s] <= rx_open_d[s];
      end
    end

    // Buffer base and burst attributes of the slot (37 bits at zonal-gateway), clocked only
    // when the slot is allocated
    logic                    slot_clk;
    logic [RobAddrWidth-1:0] base_q;
    jice_rdma_burst_t        burst_q;

    jice_clk_gate u_slot_cg (
      .clk_i    (clk_i),
      .en_i     (slot_alloc[s]),
      .test_en_i(test_en_i),
      .clk_o    (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      base_q  <= alloc_ptr_q;
      burst_q <= cmd_i.burst;
    end

    assign slot_base_q[s]  = base_q;
    assign slot_burst_q[s] = burst_q;
  end

  // -------------------------------------------------------------------------------------------
  // Drain in request order
  // -------------------------------------------------------------------------------------------
  assign head_burst     = slot_burst_q[head_q];
  // The head slot is allocated while any slot is. Its beats arrive in order, so beat hbeat_q
  // is in the buffer once the slot has received more than hbeat_q beats.
  assign head_present   = (out_cnt_q != '0) && (recv_q[head_q] > RecvWidth'(hbeat_q));
  assign head_last_beat = (hbeat_q == head_burst.len_m1);
  // The FIFO accepts the read in flight and this one without looking at its output side
  assign fifo_credit    = ((BeatCntFWidth + 1)'(fifo_count) + (BeatCntFWidth + 1)'(rd_pend_q)) <
                          (BeatCntFWidth + 1)'(BeatFifoDepth);
  assign rd_issue       = head_present && fifo_credit;
  assign release_slot   = rd_issue && head_last_beat;

  always_comb begin
    head_d   = head_q;
    hbeat_d  = hbeat_q;
    rd_ptr_d = rd_ptr_q;
    if (rd_issue) begin
      rd_ptr_d = rd_ptr_q + RobAddrWidth'(1);
      hbeat_d  = hbeat_q + 4'd1;
      if (head_last_beat) begin
        hbeat_d = '0;
        head_d  = next_slot(head_q);
      end
    end
  end

  always_comb begin
    rd_meta_d        = '0;
    rd_meta_d.lo     = (hbeat_q == '0) ? head_burst.lo : '0;
    rd_meta_d.hi     = head_last_beat ? head_burst.hi : '1;
    rd_meta_d.last   = head_last_beat && head_burst.stream_last;
    rd_meta_d.client = head_burst.client;
    rd_meta_d.user   = head_burst.user;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q      <= '0;
      alloc_ptr_q <= '0;
      out_cnt_q   <= '0;
      rob_free_q  <= RobCntWidth'(RobDepth);
      head_q      <= '0;
      hbeat_q     <= '0;
      rd_ptr_q    <= '0;
      rd_pend_q   <= 1'b0;
    end else begin
      tail_q      <= tail_d;
      alloc_ptr_q <= alloc_ptr_d;
      out_cnt_q   <= out_cnt_d;
      rob_free_q  <= rob_free_d;
      head_q      <= head_d;
      hbeat_q     <= hbeat_d;
      rd_ptr_q    <= rd_ptr_d;
      rd_pend_q   <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_meta_q <= rd_meta_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Buffer RAMs: data and error flag per position. A position is read only in a cycle after
  // its write (head_present), and rewritten only after its read returned the credit, so the
  // old-data behaviour of a same-address read and write never shows.
  // -------------------------------------------------------------------------------------------
  jice_ram_2p #(
    .Depth(RobDepth),
    .Width(DataWidth)
  ) u_data_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (r_hit),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data),
    .rd_en_i  (rd_issue),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(rd_data)
  );

  jice_ram_2p #(
    .Depth(RobDepth),
    .Width(1)
  ) u_err_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .wr_en_i  (r_hit),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_err),
    .rd_en_i  (rd_issue),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(rd_err)
  );

  always_comb begin
    fifo_in      = rd_meta_q;
    fifo_in.data = rd_data;
    fifo_in.err  = rd_err;
  end

  jice_fifo #(
    .T    (jice_rdma_beat_t),
    .Depth(BeatFifoDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .flush_i    (1'b0),
    .in_valid_i (rd_pend_q),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (beat_o),
    .count_o    (fifo_count)
  );

  assign idle_o = (out_cnt_q == '0) && !rd_pend_q && (fifo_count == '0);

  // -------------------------------------------------------------------------------------------
  // Assertions: AXI4 read rules
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(ArStable_A, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o))
  `JICE_ASSERT(ArNoPageCross_A, ar_valid_o |-> !jice_dma_crosses_page(Cfg, ar_o.addr, ar_o.len))
  `JICE_ASSERT(ArLenMax_A, ar_valid_o |-> (ar_o.len <= AxiLenWidth'(AxiMaxBurstBeats - 1)))
  `JICE_ASSERT(ArSize_A, ar_valid_o |-> (ar_o.size == AxiSizeBeat))
  `JICE_ASSERT(ArBurst_A, ar_valid_o |-> (ar_o.burst == AxiBurstIncr))
  `JICE_ASSERT(ArAligned_A, ar_valid_o |-> (ar_o.addr[BeatOffWidth-1:0] == '0))
  if (MaxBursts < (1 << IdWidth)) begin : g_ar_id_range
    `JICE_ASSERT(ArIdRange_A, ar_valid_o |-> (ar_o.id < IdWidth'(MaxBursts)))
  end
  `JICE_ASSERT(SlotsMax_A, out_cnt_q <= SlotCntWidth'(Slots))
  // An ID in use belongs to an allocated slot that still expects beats; an ID waits for beats
  // only while it is in use; an accepted AR carries an ID in use that did not wait yet
  for (genvar i = 0; i < MaxBursts; i++) begin : g_id_chk
    `JICE_ASSERT(IdSlotOpen_A, id_busy_q[i] |-> rx_open_q[id_slot_q[i]])
    `JICE_ASSERT(IdWaitBusy_A, id_wait_q[i] |-> id_busy_q[i])
  end
  `JICE_ASSERT(ArIdBusy_A, ar_take |-> id_busy_q[ar_idx] && !id_wait_q[ar_idx])
  `JICE_ASSERT(IdAllocFree_A, alloc |-> id_free)
  // R only for an ID whose burst waits for beats. A beat without one is dropped (r_stale) and
  // counted; it breaks the rule of the integration specification, section "Clocks and
  // resets" (no response of a burst issued before a reset of the engine after it)
  `JICE_ASSERT(RStale_A, !r_stale)
  // The ID's write position is the slot's base plus the beats it has received
  `JICE_ASSERT(RWrAddr_A,
               r_hit |-> (wr_addr == slot_base_q[r_slot] + RobAddrWidth'(recv_q[r_slot])))
  // RLAST exactly on the burst's last beat
  `JICE_ASSERT(RLastBeat_A,
               r_hit |-> (r_q.last == (recv_q[r_slot] == RecvWidth'(slot_burst_q[r_slot].len_m1))))

  // -------------------------------------------------------------------------------------------
  // Assertions: credits, slots and FIFOs
  // -------------------------------------------------------------------------------------------
  `JICE_ASSERT(RobFreeMax_A, rob_free_q <= RobCntWidth'(RobDepth))
  `JICE_ASSERT(RobAllocFits_A, alloc |-> (rob_free_q >= alloc_beats))
  `JICE_ASSERT(RobReadCredit_A,
               rd_issue |-> (RobCntWidth'(RobDepth) - rob_free_q > RobCntWidth'(rd_pend_q)))
  // Positions between the drain and the allocation pointer are the used credit, less the read
  // whose credit returns in this cycle
  assign rob_used_settled = RobAddrWidth'(RobCntWidth'(RobDepth) - rob_free_q -
                                         RobCntWidth'(rd_pend_q));
  `JICE_ASSERT(RobPtrCredit_A, (alloc_ptr_q - rd_ptr_q) == rob_used_settled)
  `JICE_ASSERT(SlotPtrCount_A,
               (out_cnt_q == '0) || (out_cnt_q == SlotCntWidth'(Slots)) || (tail_q != head_q))
  `JICE_ASSERT(SlotReleaseCount_A, release_slot |-> (out_cnt_q != '0))
  `JICE_ASSERT(SlotAllocFree_A, alloc |-> !rx_open_q[tail_q])
  `JICE_ASSERT(BeatFifoNoOverflow_A, rd_pend_q |-> fifo_in_ready)
  `JICE_ASSERT(BeatStable_A, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `JICE_ASSERT_ONEHOT0(SlotAllocOneHot_A, slot_alloc)
  `JICE_ASSERT_ONEHOT0(SlotRxOneHot_A, slot_rx)

endmodule : jice_rdma_rob
