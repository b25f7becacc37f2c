// q-lane GHASH in the modified Horner form on one pipelined GF(2^128) multiplier, for two data
// streams (look-aside and inline) and lent slots.
//
// Block i of a hash enters lane i mod q and updates acc = (acc + block) * H^pow; the hash is the
// sum of the lane accumulators. The sender gives only first/last flags: each stream's look-ahead
// (jice_ghash_lookahead) holds q - 1 blocks and selects pow = min(q, blocks left). The q lanes
// are time slots of one multiplier of L <= q stages (a lane's product is back by its next block,
// forwarded when L = q). Each stream alternates between two accumulator sets; lent IV hashes use
// a fifth. Multiplier priority: an inline block, then a lent slot (raw product x * h, or an
// IV-hash block whose power the sender gives in h), then a look-aside block.
// Latency: a hash is valid min(q, n) + L - 1 cycles after the last block of an n-block hash was
// taken (multiplier free), in the cycle its last product leaves the multiplier (the consumer
// registers it); a lent result L + 1 cycles after its slot (registered). One block per cycle per
// stream, no bubble between hashes of any length.
// Handshakes: blk, hpow and lend are valid/ready (lend_ready_o low only while an inline block
// issues); hpow is taken as the first block of its hash issues; hash_o and lend_res_o are pulses.
// busy_o: a complete hash in a look-ahead, a slot or a lent result in flight. Wide registers
// have clock gates opened by their loads; purge_i zeroes those without work ("GHASH unit",
// section "Clock gates and key purge").
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ghash
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_hpow_t = `JICE_HPOW_T(Cfg),
  localparam int unsigned Lanes = Cfg.GhashLanes,
  localparam int unsigned MulStages = Cfg.GhashMulStages
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  test_en_i,  // forces the register clock gates open
  input  logic                  purge_i,    // key purge: clear key-derived registers without work
  // data blocks of each stream (index StreamLookaside, StreamInline), block order
  input  logic [NumStreams-1:0] blk_valid_i,
  output logic [NumStreams-1:0] blk_ready_o,
  input  jice_ghash_blk_t       blk_i           [NumStreams],
  // H powers of each stream's next data hash: hpow_i[s][i] = H^(i+1)
  input  logic [NumStreams-1:0] hpow_valid_i,
  output logic [NumStreams-1:0] hpow_ready_o,
  input  jice_hpow_t            hpow_i          [NumStreams],
  // lent slots
  input  logic                  lend_valid_i,
  output logic                  lend_ready_o,
  input  jice_ghlend_t          lend_i,
  input  logic                  lend_id_i,
  // data hash results, in order per stream, one shared value
  output logic [NumStreams-1:0] hash_valid_o,
  output logic [127:0]          hash_o,
  // lent slot results: raw products and IV hashes, in slot order
  output logic                  lend_res_valid_o,
  output logic [127:0]          lend_res_o,
  output logic                  lend_res_id_o,
  // work inside: a complete hash in a look-ahead, a multiplier slot or a result register
  output logic                  busy_o
);

  `JICE_STATIC_ASSERT(LanesRange_A, Lanes >= 1 && Lanes <= MaxLanes, "Cfg.GhashLanes must be 1..8")
  `JICE_STATIC_ASSERT(MulStagesRange_A, MulStages >= 1 && MulStages <= MaxMulStages,
                      "Cfg.GhashMulStages must be 1..8")
  // A lane's next block enters Lanes slots after its previous one: the product must be back
  `JICE_STATIC_ASSERT(MulStagesLanes_A, MulStages <= Lanes,
                      "Cfg.GhashMulStages must not exceed Cfg.GhashLanes")
  `JICE_STATIC_ASSERT(StreamsCheck_A, NumStreams == 2 && StreamInline == 1,
                      "jice_ghash_pkg: two streams, the inline stream at index 1")

  localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned NumSets = 2;  // data accumulator sets per stream (ping-pong)
  localparam logic [LaneWidth-1:0] LastLane = LaneWidth'(Lanes - 1);

  // State of one multiplier slot, carried beside the multiplier pipeline
  typedef struct packed {
    jice_ghash_slot_e     kind;
    logic                 stream;  // data stream of a data slot
    logic                 set;     // data accumulator set of the stream
    logic [LaneWidth-1:0] lane;
    logic                 last;    // last block of its hash: the product closes the hash
    logic [Lanes-1:0]     others;  // lanes of the hash summed with the last product
    logic                 id;      // lend_id_i of a lent slot
  } slot_meta_t;

  function automatic logic [LaneWidth-1:0] lane_after(logic [LaneWidth-1:0] lane);
    return (lane == LastLane) ? '0 : lane + 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Look-ahead of each stream and the multiplier slot selection
  // -----------------------------------------------------------------------------------------------
  logic            [NumStreams-1:0] issue_valid;
  logic            [NumStreams-1:0] issue;
  jice_ghash_blk_t                  issue_blk   [NumStreams];
  logic            [       127:0]   issue_h     [NumStreams];
  logic            [NumStreams-1:0] pending;
  logic            [NumStreams-1:0] open;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    jice_ghash_lookahead #(
      .Cfg(Cfg)
    ) u_lookahead (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .purge_i      (purge_i),
      .blk_valid_i  (blk_valid_i[s]),
      .blk_ready_o  (blk_ready_o[s]),
      .blk_i        (blk_i[s]),
      .hpow_valid_i (hpow_valid_i[s]),
      .hpow_ready_o (hpow_ready_o[s]),
      .hpow_i       (hpow_i[s]),
      .issue_valid_o(issue_valid[s]),
      .issue_i      (issue[s]),
      .issue_blk_o  (issue_blk[s]),
      .issue_h_o    (issue_h[s]),
      .pending_o    (pending[s]),
      .open_o       (open[s])
    );
  end

  logic            lend_take;
  logic            blk_take;
  logic            sel;  // stream of the data block taken
  jice_ghash_blk_t sel_blk;
  logic [127:0]    sel_h;

  // An inline block first, then a lent slot, then a look-aside block
  assign issue[StreamInline]    = issue_valid[StreamInline];
  assign lend_take              = lend_valid_i && !issue_valid[StreamInline];
  assign issue[StreamLookaside] = issue_valid[StreamLookaside] && !issue_valid[StreamInline] &&
                                  !lend_valid_i;
  assign lend_ready_o           = !issue_valid[StreamInline];
  assign blk_take               = |issue;
  assign sel                    = issue_valid[StreamInline];
  assign sel_blk                = issue_blk[sel];
  assign sel_h                  = issue_h[sel];

  // -----------------------------------------------------------------------------------------------
  // Lane position of each stream's data hash and of the IV hash. A lane's first block of a hash
  // ("wrap" clear) starts from zero instead of the accumulator, so no set needs clearing.
  // -----------------------------------------------------------------------------------------------
  logic [LaneWidth-1:0] data_lane_d[NumStreams];
  logic [LaneWidth-1:0] data_lane_q[NumStreams];
  logic [NumStreams-1:0] data_wrap_d;
  logic [NumStreams-1:0] data_wrap_q;
  logic [NumStreams-1:0] data_set_d;
  logic [NumStreams-1:0] data_set_q;
  logic [LaneWidth-1:0] iv_lane_d;
  logic [LaneWidth-1:0] iv_lane_q;
  logic                 iv_wrap_d;
  logic                 iv_wrap_q;

  slot_meta_t ent_meta;
  logic       ent_wrap;

  always_comb begin : p_entry_slot
    ent_meta        = '0;
    ent_meta.kind   = SLOT_DATA;
    ent_meta.stream = sel;
    ent_meta.set    = data_set_q[sel];
    ent_meta.id     = lend_id_i;
    ent_wrap        = 1'b0;
    if (lend_take) begin
      if (lend_i.raw) begin
        ent_meta.kind = SLOT_RAW;
      end else begin
        ent_meta.kind = SLOT_IV;
        ent_meta.lane = lend_i.first ? '0 : iv_lane_q;
        ent_meta.last = lend_i.last;
        ent_wrap      = !lend_i.first && iv_wrap_q;
      end
    end else begin
      ent_meta.lane = sel_blk.first ? '0 : data_lane_q[sel];
      ent_meta.last = sel_blk.last;
      ent_wrap      = !sel_blk.first && data_wrap_q[sel];
    end
    // Lanes holding a product of this hash: all after the first wrap, else the lower ones
    for (int unsigned j = 0; j < Lanes; j++) begin
      ent_meta.others[j] = (ent_meta.kind != SLOT_RAW) && (LaneWidth'(j) != ent_meta.lane) &&
                           (ent_wrap || (LaneWidth'(j) < ent_meta.lane));
    end
  end

  always_comb begin : p_data_lane
    for (int unsigned s = 0; s < NumStreams; s++) begin
      data_lane_d[s] = data_lane_q[s];
      data_wrap_d[s] = data_wrap_q[s];
      data_set_d[s]  = data_set_q[s];
      if (issue[s]) begin
        data_lane_d[s] = lane_after(ent_meta.lane);
        data_wrap_d[s] = ent_wrap || (ent_meta.lane == LastLane);
        if (sel_blk.last) begin
          data_set_d[s] = !data_set_q[s];
        end
      end
    end
  end

  always_comb begin : p_iv_lane
    iv_lane_d = iv_lane_q;
    iv_wrap_d = iv_wrap_q;
    if (lend_take && !lend_i.raw) begin
      iv_lane_d = lane_after(ent_meta.lane);
      iv_wrap_d = ent_wrap || (ent_meta.lane == LastLane);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_lane_q <= '{default: '0};
      data_wrap_q <= '0;
      data_set_q  <= '0;
      iv_lane_q   <= '0;
      iv_wrap_q   <= 1'b0;
    end else begin
      data_lane_q <= data_lane_d;
      data_wrap_q <= data_wrap_d;
      data_set_q  <= data_set_d;
      iv_lane_q   <= iv_lane_d;
      iv_wrap_q   <= iv_wrap_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Multiplier and slot state
  // -----------------------------------------------------------------------------------------------
  logic [127:0] acc_q   [NumStreams][NumSets][Lanes];  // data hash lane accumulators
  logic [127:0] iv_acc_q[Lanes];  // IV hash lane accumulators
  logic         mul_in_valid;
  logic [127:0] mul_a;
  logic [127:0] mul_b;
  logic         mul_out_valid;
  logic [127:0] mul_p;
  slot_meta_t   meta_q    [MulStages];
  logic         meta_vld_q[MulStages];
  slot_meta_t   out_meta;

  assign mul_in_valid = lend_take || blk_take;
  assign out_meta     = meta_q[MulStages-1];

  // Previous lane values. A first block (wrap clear) ignores them, so the candidate lane is the
  // lane counter itself and the selection depends on registers only. With L = q a lane's product
  // leaves the multiplier in the cycle its next block enters and is forwarded.
  logic [NumStreams-1:0] fwd_data;
  logic                  fwd_iv;
  logic [127:0]          prev_data;
  logic [127:0]          prev_iv;
  logic                  data_wrap;
  logic                  iv_wrap;

  if (MulStages == Lanes) begin : g_fwd
    // Registered one cycle ahead: the slot that leaves the multiplier next cycle against the
    // lanes the next data block of each stream and the next IV block will use
    logic                  next_vld;
    jice_ghash_slot_e      next_kind;
    logic                  next_stream;
    logic                  next_set;
    logic [ LaneWidth-1:0] next_lane;
    logic [NumStreams-1:0] fwd_data_d;
    logic [NumStreams-1:0] fwd_data_q;
    logic                  fwd_iv_d;
    logic                  fwd_iv_q;
    if (MulStages == 1) begin : g_next_in
      assign next_vld    = mul_in_valid;
      assign next_kind   = ent_meta.kind;
      assign next_stream = ent_meta.stream;
      assign next_set    = ent_meta.set;
      assign next_lane   = ent_meta.lane;
    end else begin : g_next_pipe
      assign next_vld    = meta_vld_q[MulStages-2];
      assign next_kind   = meta_q[MulStages-2].kind;
      assign next_stream = meta_q[MulStages-2].stream;
      assign next_set    = meta_q[MulStages-2].set;
      assign next_lane   = meta_q[MulStages-2].lane;
    end
    for (genvar s = 0; s < NumStreams; s++) begin : g_fwd_stream
      assign fwd_data_d[s] = next_vld && (next_kind == SLOT_DATA) && (next_stream == 1'(s)) &&
                             (next_set == data_set_d[s]) && (next_lane == data_lane_d[s]);
      `JICE_ASSERT(FwdData_A,
                   fwd_data[s] == (mul_out_valid && (out_meta.kind == SLOT_DATA) &&
                   (out_meta.stream == 1'(s)) && (out_meta.set == data_set_q[s]) &&
                   (out_meta.lane == data_lane_q[s])))
    end
    assign fwd_iv_d = next_vld && (next_kind == SLOT_IV) && (next_lane == iv_lane_d);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_data_q <= '0;
        fwd_iv_q   <= 1'b0;
      end else begin
        fwd_data_q <= fwd_data_d;
        fwd_iv_q   <= fwd_iv_d;
      end
    end
    assign fwd_data = fwd_data_q;
    assign fwd_iv   = fwd_iv_q;
    `JICE_ASSERT(
      FwdIv_A,
      fwd_iv == (mul_out_valid && (out_meta.kind == SLOT_IV) && (out_meta.lane == iv_lane_q)))
  end else begin : g_no_fwd
    assign fwd_data = '0;
    assign fwd_iv   = 1'b0;
  end

  // Accumulator of the lane the next block will use, per stream, read one cycle ahead from the
  // values the accumulators take at this edge, so that the operand path starts at a register
  logic [127:0]          next_acc_data_q[NumStreams];
  logic [127:0]          next_acc_iv_d;
  logic                  iv_open_d;  // an IV hash is open: its first block issued, not its last
  logic                  iv_open_q;
  logic [127:0]          next_acc_iv_q;
  logic                  data_acc_wr;
  logic                  iv_acc_wr;
  logic                  iv_take;
  logic [ LaneWidth-1:0] iv_lane_take;

  assign data_acc_wr = mul_out_valid && (out_meta.kind == SLOT_DATA) && !out_meta.last;
  assign iv_acc_wr   = mul_out_valid && (out_meta.kind == SLOT_IV) && !out_meta.last;

  // Value a lane accumulator holds after this edge
  function automatic logic [127:0] acc_after(logic [127:0] acc, logic wr, logic [127:0] prod);
    return wr ? prod : acc;
  endfunction

  // Lane after a taken block. After a last block the next block starts a hash and ignores the
  // accumulator, so the set change of a last block does not matter here.
  for (genvar s = 0; s < NumStreams; s++) begin : g_next_acc
    logic [LaneWidth-1:0] lane_take;
    logic                 stream_wr;
    logic [127:0]         hold;
    logic [127:0]         move;
    logic [127:0]         next_acc_d;

    assign lane_take  = lane_after(issue_blk[s].first ? '0 : data_lane_q[s]);
    assign stream_wr  = data_acc_wr && (out_meta.stream == 1'(s));
    assign hold       = acc_after(acc_q[s][data_set_q[s]][data_lane_q[s]], stream_wr &&
                                  (out_meta.set == data_set_q[s]) &&
                                  (out_meta.lane == data_lane_q[s]), mul_p);
    assign move       = acc_after(acc_q[s][data_set_q[s]][lane_take], stream_wr &&
                                  (out_meta.set == data_set_q[s]) && (out_meta.lane == lane_take),
                                  mul_p);
    logic                 clear;
    logic                 copy_clk;
    assign next_acc_d = issue[s] ? move : hold;
    // Without an open hash the copy serves no block: the next one is a first block
    assign clear      = purge_i && !open[s] && !issue[s];

    // Coarse gate: the copy changes only when a block issues (one is offered or a complete hash
    // is held) or a product of the stream is written. With the gate open and neither, next_acc_d
    // is the value the copy already holds (same set, lane and accumulator), so no enable
    // multiplexer is needed.
    jice_clk_gate u_copy_cg (
      .clk_i    (clk_i),
      .en_i     (blk_valid_i[s] || pending[s] || stream_wr || purge_i),
      .test_en_i(test_en_i),
      .clk_o    (copy_clk)
    );

    logic [127:0] copy_d;
    logic [127:0] copy_q;
    assign copy_d = clear ? '0 : next_acc_d;
    always_ff @(posedge copy_clk) begin
      copy_q <= copy_d;
    end
    assign next_acc_data_q[s] = copy_q;
  end

  assign iv_lane_take = lane_after(lend_i.first ? '0 : iv_lane_q);
  assign iv_take      = lend_take && !lend_i.raw;
  assign iv_open_d    = iv_take ? !lend_i.last : iv_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iv_open_q <= 1'b0;
    end else begin
      iv_open_q <= iv_open_d;
    end
  end

  always_comb begin : p_next_acc_iv
    logic [127:0] iv_hold;
    logic [127:0] iv_move;
    logic         wr_hold;
    logic         wr_move;
    wr_hold       = iv_acc_wr && (out_meta.lane == iv_lane_q);
    wr_move       = iv_acc_wr && (out_meta.lane == iv_lane_take);
    iv_hold       = acc_after(iv_acc_q[iv_lane_q], wr_hold, mul_p);
    iv_move       = acc_after(iv_acc_q[iv_lane_take], wr_move, mul_p);
    next_acc_iv_d = iv_take ? iv_move : iv_hold;
  end

  logic         iv_copy_clear;
  logic         iv_copy_clk;
  logic [127:0] iv_copy_d;

  assign iv_copy_clear = purge_i && !iv_open_q && !iv_take;
  assign iv_copy_d     = iv_copy_clear ? '0 : next_acc_iv_d;

  jice_clk_gate u_iv_copy_cg (
    .clk_i    (clk_i),
    .en_i     (lend_valid_i || iv_acc_wr || purge_i),
    .test_en_i(test_en_i),
    .clk_o    (iv_copy_clk)
  );

  // As for the data copies: with the gate open and no IV block taken or product written,
  // next_acc_iv_d is the value the copy already holds
  always_ff @(posedge iv_copy_clk) begin
    next_acc_iv_q <= iv_copy_d;
  end

  assign prev_data = fwd_data[sel] ? mul_p : next_acc_data_q[sel];
  assign prev_iv   = fwd_iv ? mul_p : next_acc_iv_q;
  assign data_wrap = !sel_blk.first && data_wrap_q[sel];
  assign iv_wrap   = !lend_i.raw && !lend_i.first && iv_wrap_q;

  always_comb begin : p_operands
    if (lend_take) begin
      mul_a = lend_i.x ^ (iv_wrap ? prev_iv : '0);
      mul_b = lend_i.h;
    end else begin
      mul_a = sel_blk.data ^ (data_wrap ? prev_data : '0);
      mul_b = sel_h;
    end
  end

  // Coarse enable of the multiplier's first bank: a slot can enter only when a block is offered,
  // a complete hash is held or a lent slot is offered
  logic mul_in_gate;

  assign mul_in_gate = (|blk_valid_i) || (|pending) || lend_valid_i;

  jice_gf128_mul #(
    .MulStages(MulStages)
  ) u_mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (test_en_i),
    .purge_i    (purge_i),
    .in_gate_i  (mul_in_gate),
    .in_valid_i (mul_in_valid),
    .a_i        (mul_a),
    .b_i        (mul_b),
    .out_valid_o(mul_out_valid),
    .p_o        (mul_p)
  );

  // Slot state pipeline, same latency as the multiplier; enabled by the slot valid
  for (genvar s = 0; s < MulStages; s++) begin : g_meta
    logic       vld_in;
    slot_meta_t meta_in;
    if (s == 0) begin : g_first
      assign vld_in  = mul_in_valid;
      assign meta_in = ent_meta;
    end else begin : g_next
      assign vld_in  = meta_vld_q[s-1];
      assign meta_in = meta_q[s-1];
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_vld_q[s] <= 1'b0;
      end else begin
        meta_vld_q[s] <= vld_in;
      end
    end
    always_ff @(posedge clk_i) begin
      if (vld_in) begin
        meta_q[s] <= meta_in;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Product leaving the multiplier: accumulator update, or the hash when it is the last one.
  // All earlier products of the hash left in earlier cycles (one pipeline, in order), so the other
  // lanes already hold their final values; a raw slot has no other lanes and returns the product.
  // A data hash leaves in this cycle, from the product register and the accumulators through the
  // lane sum, so that its consumer (the tag unit) registers it together with E(K, J0); lent
  // results are registered here.
  // -----------------------------------------------------------------------------------------------
  logic [     127:0] comb;
  logic [NumStreams-1:0] hash_valid_d;
  logic              res_valid_d;
  logic              res_valid_q;
  logic [     127:0] res_q;
  logic              res_id_q;

  always_comb begin : p_combine
    comb = mul_p;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (out_meta.others[j]) begin
        comb = comb ^ ((out_meta.kind == SLOT_IV) ? iv_acc_q[j] :
                       acc_q[out_meta.stream][out_meta.set][j]);
      end
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_hash_valid
    assign hash_valid_d[s] = mul_out_valid && (out_meta.kind == SLOT_DATA) && out_meta.last &&
                             (out_meta.stream == 1'(s));
  end
  assign res_valid_d = mul_out_valid &&
                       ((out_meta.kind == SLOT_RAW) || ((out_meta.kind == SLOT_IV) &&
                                                        out_meta.last));

  // Sets in use: a hash open on the set, or a product of the set in the multiplier. An idle set
  // is read by no later slot before that slot's hash writes it, so a purge may zero it.
  logic [NumSets-1:0] set_busy[NumStreams];
  logic               iv_busy;

  always_comb begin : p_set_busy
    for (int unsigned s = 0; s < NumStreams; s++) begin
      for (int unsigned k = 0; k < NumSets; k++) begin
        set_busy[s][k] = open[s] && (data_set_q[s] == 1'(k));
      end
    end
    iv_busy = iv_open_q;
    for (int unsigned st = 0; st < MulStages; st++) begin
      if (meta_vld_q[st] && (meta_q[st].kind == SLOT_DATA)) begin
        set_busy[meta_q[st].stream][meta_q[st].set] = 1'b1;
      end
      if (meta_vld_q[st] && (meta_q[st].kind == SLOT_IV)) begin
        iv_busy = 1'b1;
      end
    end
  end

  // Each lane accumulator on its own clock gate, open for a product of its lane or a purge
  for (genvar j = 0; j < Lanes; j++) begin : g_acc
    logic iv_we;
    logic iv_clear;
    logic iv_clk;
    assign iv_we    = iv_acc_wr && (out_meta.lane == LaneWidth'(j));
    assign iv_clear = purge_i && !iv_busy;
    jice_clk_gate u_iv_acc_cg (
      .clk_i    (clk_i),
      .en_i     (iv_we || iv_clear),
      .test_en_i(test_en_i),
      .clk_o    (iv_clk)
    );
    logic [127:0] iv_bank_d;
    logic [127:0] iv_bank_q;
    assign iv_bank_d = iv_we ? mul_p : '0;
    always_ff @(posedge iv_clk) begin
      iv_bank_q <= iv_bank_d;
    end
    assign iv_acc_q[j] = iv_bank_q;
    for (genvar s = 0; s < NumStreams; s++) begin : g_stream_acc
      for (genvar k = 0; k < NumSets; k++) begin : g_set
        logic we;
        logic clear;
        logic acc_clk;
        assign we    = data_acc_wr && (out_meta.stream == 1'(s)) && (out_meta.set == 1'(k)) &&
                       (out_meta.lane == LaneWidth'(j));
        assign clear = purge_i && !set_busy[s][k];
        jice_clk_gate u_acc_cg (
          .clk_i    (clk_i),
          .en_i     (we || clear),
          .test_en_i(test_en_i),
          .clk_o    (acc_clk)
        );
        logic [127:0] bank_d;
        logic [127:0] bank_q;
        assign bank_d = we ? mul_p : '0;
        always_ff @(posedge acc_clk) begin
          bank_q <= bank_d;
        end
        assign acc_q[s][k][j] = bank_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= res_valid_d;
    end
  end

  logic res_clk;

  // The lent result register: loaded with a result, zeroed by a purge that loads nothing
  jice_clk_gate u_res_cg (
    .clk_i    (clk_i),
    .en_i     (res_valid_d || purge_i),
    .test_en_i(test_en_i),
    .clk_o    (res_clk)
  );

  logic [127:0] res_d;
  logic         res_id_d;

  assign res_d    = res_valid_d ? comb : '0;
  assign res_id_d = res_valid_d && out_meta.id;

  always_ff @(posedge res_clk) begin
    res_q    <= res_d;
    res_id_q <= res_id_d;
  end

  assign hash_valid_o     = hash_valid_d;
  assign hash_o           = comb;
  assign lend_res_valid_o = res_valid_q;
  assign lend_res_o       = res_q;
  assign lend_res_id_o    = res_id_q;

  logic meta_busy;

  always_comb begin : p_meta_busy
    meta_busy = 1'b0;
    for (int unsigned s = 0; s < MulStages; s++) begin
      meta_busy = meta_busy || meta_vld_q[s];
    end
  end

  assign busy_o = (|pending) || mul_in_valid || meta_busy || res_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  `JICE_ASSERT(LendStable_A, lend_valid_i && !lend_ready_o |=> lend_valid_i && $stable
                             ({lend_i, lend_id_i}))
  `JICE_ASSERT(MetaValid_A, mul_out_valid == meta_vld_q[MulStages-1])
  `JICE_ASSERT_ONEHOT0(OneSlot_A, {lend_take, issue})
  // Grants, checked on the slot that enters the multiplier: no slot is left empty while a block
  // or a lent slot waits; an inline block always gets its slot; a lent slot waits only for an
  // inline block
  `JICE_ASSERT(NoIdleSlot_A, (|issue_valid) || lend_valid_i |-> mul_in_valid)
  `JICE_ASSERT(InlineSlotKind_A, issue_valid[StreamInline] |-> (ent_meta.kind == SLOT_DATA))
  `JICE_ASSERT(InlineSlotStream_A,
               issue_valid[StreamInline] |-> (ent_meta.stream == 1'(StreamInline)))
  `JICE_ASSERT(LendSlot_A,
               lend_valid_i && !issue_valid[StreamInline] |-> (ent_meta.kind != SLOT_DATA))
  `JICE_ASSERT(OneHashPerCycle_A, $onehot0(hash_valid_d) && !(|hash_valid_d && res_valid_d))
  if ((1 << LaneWidth) != Lanes) begin : g_lane_range
    `JICE_ASSERT(LaneRange_A, mul_in_valid |-> (ent_meta.lane <= LastLane))
  end

  `JICE_ASSERT(IvFraming_A, lend_valid_i && !lend_i.raw |-> (lend_i.first == !iv_open_q))

  // A lane's previous product has left the multiplier (or leaves now and is forwarded) before
  // the lane's next block of the same hash enters
  logic [Lanes-1:0] data_busy_q[NumStreams][NumSets];
  logic [Lanes-1:0] iv_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_busy_q <= '{default: '0};
      iv_busy_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        for (int unsigned k = 0; k < NumSets; k++) begin
          for (int unsigned j = 0; j < Lanes; j++) begin
            if (mul_in_valid && (ent_meta.kind == SLOT_DATA) && (ent_meta.stream == 1'(s)) &&
                (ent_meta.set == 1'(k)) && (ent_meta.lane == LaneWidth'(j))) begin
              data_busy_q[s][k][j] <= 1'b1;
            end else if (mul_out_valid && (out_meta.kind == SLOT_DATA) &&
                         (out_meta.stream == 1'(s)) && (out_meta.set == 1'(k)) &&
                         (out_meta.lane == LaneWidth'(j))) begin
              data_busy_q[s][k][j] <= 1'b0;
            end
          end
        end
      end
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (mul_in_valid && (ent_meta.kind == SLOT_IV) && (ent_meta.lane == LaneWidth'(j))) begin
          iv_busy_q[j] <= 1'b1;
        end else if (mul_out_valid && (out_meta.kind == SLOT_IV) &&
                     (out_meta.lane == LaneWidth'(j))) begin
          iv_busy_q[j] <= 1'b0;
        end
      end
    end
  end

  logic data_lane_busy;

  assign data_lane_busy = data_busy_q[sel][data_set_q[sel]][data_lane_q[sel]];

  `JICE_ASSERT(DataAccReady_A, blk_take && data_wrap |-> (!data_lane_busy || fwd_data[sel]))
  `JICE_ASSERT(IvAccReady_A, lend_take && iv_wrap |-> (!iv_busy_q[iv_lane_q] || fwd_iv))
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_check
    `JICE_ASSERT(
      NextAccData_A,
      open[s] && data_wrap_q[s] |-> (next_acc_data_q[s] == acc_q[s][data_set_q[s]][data_lane_q[s]]))
  end
  `JICE_ASSERT(NextAccIv_A, iv_open_q && iv_wrap_q |-> (next_acc_iv_q == iv_acc_q[iv_lane_q]))
  `JICE_ASSERT(
    WrapLane_A,
    mul_in_valid && ent_wrap |-> (ent_meta.lane == (lend_take ? iv_lane_q : data_lane_q[sel])))
`endif

endmodule : jice_ghash
