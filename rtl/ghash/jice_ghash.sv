// q-lane GHASH in the modified Horner form on one pipelined GF(2^128) multiplier.
//
// Block i of a hash enters lane i mod q and updates acc = (acc + block) * H^pow, pow given by the
// sender (min(q, blocks left including this one)); the hash is the sum of the lane accumulators.
// The q lanes are time slots of one multiplier of MulStages (L <= q) stages: the product of a
// lane is back no later than the lane's next block (q slots later), through a forwarding path
// when L = q. Data hashes alternate between two accumulator sets; lent IV hashes use a third.
// Lent slots (lend_*) take the multiplier before data blocks: raw products x * h, or blocks of an
// IV hash whose power the sender gives in h.
// Latency: a hash (or lent result) is valid L + 1 cycles after its last block (or raw slot) was
// taken. One block per cycle, no bubble between hashes of any length.
// Handshakes: blk, hpow and lend are valid/ready (lend_ready_o is always 1; blk_ready_o is low
// while a lent slot is taken, and for a first block until its H powers are valid). hpow is taken
// together with the first block of its hash. hash_o and lend_res_o are one-cycle pulses, no ready.
module jice_ghash
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ghash_pkg::*;
#(
  parameter int unsigned Lanes     = GhashLanes,
  parameter int unsigned MulStages = GhashMulStages
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // data blocks, block order
  input  logic                blk_valid_i,
  output logic                blk_ready_o,
  input  logic [127:0]        blk_i,
  input  logic [PowWidth-1:0] blk_pow_i,
  input  logic                blk_first_i,
  input  logic                blk_last_i,
  // H powers of the next data hash: hpow_i[i] = H^(i+1)
  input  logic                hpow_valid_i,
  output logic                hpow_ready_o,
  input  jice_hpow_t          hpow_i,
  // lent slots
  input  logic                lend_valid_i,
  output logic                lend_ready_o,
  input  jice_ghlend_t        lend_i,
  input  logic                lend_id_i,
  // data hash results, in order
  output logic                hash_valid_o,
  output logic [127:0]        hash_o,
  // lent slot results: raw products and IV hashes, in slot order
  output logic                lend_res_valid_o,
  output logic [127:0]        lend_res_o,
  output logic                lend_res_id_o
);

  `include "jice_assert.svh"

  `JICE_STATIC_ASSERT(LanesRange_A, Lanes >= 1 && Lanes <= MaxLanes && Lanes <= GhashLanes,
                      "Lanes must be 1..8 and at most GhashLanes")
  `JICE_STATIC_ASSERT(MulStagesRange_A, MulStages >= 1 && MulStages <= MaxMulStages,
                      "MulStages must be 1..8")
  // A lane's next block enters Lanes slots after its previous one: the product must be back
  `JICE_STATIC_ASSERT(MulStagesLanes_A, MulStages <= Lanes,
                      "multiplier latency MulStages must not exceed the lane count Lanes")

  localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned NumSets = 2;  // data accumulator sets (ping-pong)
  localparam logic [LaneWidth-1:0] LastLane = LaneWidth'(Lanes - 1);

  // State of one multiplier slot, carried beside the multiplier pipeline
  typedef struct packed {
    jice_ghash_slot_e     kind;
    logic                 set;     // data accumulator set
    logic [LaneWidth-1:0] lane;
    logic                 last;    // last block of its hash: the product closes the hash
    logic [Lanes-1:0]     others;  // lanes of the hash summed with the last product
    logic                 id;      // lend_id_i of a lent slot
  } slot_meta_t;

  function automatic logic [LaneWidth-1:0] lane_after(logic [LaneWidth-1:0] lane);
    return (lane == LastLane) ? '0 : lane + 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Slot selection: a lent slot has priority; a first block also needs its H powers
  // -----------------------------------------------------------------------------------------------
  logic lend_take;
  logic blk_take;
  logic hpow_take;

  assign lend_ready_o = 1'b1;
  assign blk_ready_o  = !lend_valid_i && (!blk_first_i || hpow_valid_i);
  assign hpow_ready_o = blk_valid_i && blk_first_i && !lend_valid_i;
  assign lend_take    = lend_valid_i;
  assign blk_take     = blk_valid_i && blk_ready_o;
  assign hpow_take    = hpow_valid_i && hpow_ready_o;

  // -----------------------------------------------------------------------------------------------
  // Lane position of the data hash and of the IV hash. A lane's first block of a hash ("wrap"
  // clear) starts from zero instead of the accumulator, so no set needs clearing.
  // -----------------------------------------------------------------------------------------------
  logic [LaneWidth-1:0] data_lane_d;
  logic [LaneWidth-1:0] data_lane_q;
  logic                 data_wrap_d;
  logic                 data_wrap_q;
  logic                 data_set_d;
  logic                 data_set_q;
  logic [LaneWidth-1:0] iv_lane_d;
  logic [LaneWidth-1:0] iv_lane_q;
  logic                 iv_wrap_d;
  logic                 iv_wrap_q;

  slot_meta_t ent_meta;
  logic       ent_wrap;

  always_comb begin : p_entry_slot
    ent_meta        = '0;
    ent_meta.kind   = SLOT_DATA;
    ent_meta.set    = data_set_q;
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
      ent_meta.lane = blk_first_i ? '0 : data_lane_q;
      ent_meta.last = blk_last_i;
      ent_wrap      = !blk_first_i && data_wrap_q;
    end
    // Lanes holding a product of this hash: all after the first wrap, else the lower ones
    for (int unsigned j = 0; j < Lanes; j++) begin
      ent_meta.others[j] = (ent_meta.kind != SLOT_RAW) && (LaneWidth'(j) != ent_meta.lane) &&
                           (ent_wrap || (LaneWidth'(j) < ent_meta.lane));
    end
  end

  always_comb begin : p_data_lane
    data_lane_d = data_lane_q;
    data_wrap_d = data_wrap_q;
    data_set_d  = data_set_q;
    if (blk_take) begin
      data_lane_d = lane_after(ent_meta.lane);
      data_wrap_d = ent_wrap || (ent_meta.lane == LastLane);
      if (blk_last_i) begin
        data_set_d = !data_set_q;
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
      data_lane_q <= '0;
      data_wrap_q <= 1'b0;
      data_set_q  <= 1'b0;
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

  // H powers of the current data hash: taken with its first block, used by the later blocks
  jice_hpow_t hpow_q;

  always_ff @(posedge clk_i) begin
    if (hpow_take) begin
      hpow_q <= hpow_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Multiplier and slot state
  // -----------------------------------------------------------------------------------------------
  logic [127:0] acc_q[NumSets][Lanes];  // data hash lane accumulators
  logic [127:0] iv_acc_q[Lanes];        // IV hash lane accumulators
  logic         mul_in_valid;
  logic [127:0] mul_a;
  logic [127:0] mul_b;
  logic         mul_out_valid;
  logic [127:0] mul_p;
  slot_meta_t   meta_q[MulStages];
  logic         meta_vld_q[MulStages];
  slot_meta_t   out_meta;

  assign mul_in_valid = lend_take || blk_take;
  assign out_meta     = meta_q[MulStages-1];

  // Previous lane values. A first block (wrap clear) ignores them, so the candidate lane is the
  // lane counter itself and the selection depends on registers only. With L = q a lane's product
  // leaves the multiplier in the cycle its next block enters and is forwarded.
  logic         fwd_data;
  logic         fwd_iv;
  logic [127:0] prev_data;
  logic [127:0] prev_iv;
  logic [127:0] hsel_q;
  logic [127:0] hsel_i;
  logic         data_wrap;
  logic         iv_wrap;

  if (MulStages == Lanes) begin : g_fwd
    // Registered one cycle ahead: the slot that leaves the multiplier next cycle against the
    // lanes the next data and IV blocks will use
    logic                 next_vld;
    jice_ghash_slot_e     next_kind;
    logic                 next_set;
    logic [LaneWidth-1:0] next_lane;
    logic                 fwd_data_d;
    logic                 fwd_data_q;
    logic                 fwd_iv_d;
    logic                 fwd_iv_q;
    if (MulStages == 1) begin : g_next_in
      assign next_vld  = mul_in_valid;
      assign next_kind = ent_meta.kind;
      assign next_set  = ent_meta.set;
      assign next_lane = ent_meta.lane;
    end else begin : g_next_pipe
      assign next_vld  = meta_vld_q[MulStages-2];
      assign next_kind = meta_q[MulStages-2].kind;
      assign next_set  = meta_q[MulStages-2].set;
      assign next_lane = meta_q[MulStages-2].lane;
    end
    assign fwd_data_d = next_vld && (next_kind == SLOT_DATA) && (next_set == data_set_d) &&
                        (next_lane == data_lane_d);
    assign fwd_iv_d   = next_vld && (next_kind == SLOT_IV) && (next_lane == iv_lane_d);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_data_q <= 1'b0;
        fwd_iv_q   <= 1'b0;
      end else begin
        fwd_data_q <= fwd_data_d;
        fwd_iv_q   <= fwd_iv_d;
      end
    end
    assign fwd_data = fwd_data_q;
    assign fwd_iv   = fwd_iv_q;
    `JICE_ASSERT(FwdData_A,
                 fwd_data == (mul_out_valid && (out_meta.kind == SLOT_DATA) &&
                 (out_meta.set == data_set_q) && (out_meta.lane == data_lane_q)))
    `JICE_ASSERT(
      FwdIv_A,
      fwd_iv == (mul_out_valid && (out_meta.kind == SLOT_IV) && (out_meta.lane == iv_lane_q)))
  end else begin : g_no_fwd
    assign fwd_data = 1'b0;
    assign fwd_iv   = 1'b0;
  end

  // Accumulator of the lane the next block will use, read one cycle ahead from the values the
  // accumulators take at this edge, so that the operand path starts at a register
  logic [127:0] next_acc_data_d;
  logic [127:0] next_acc_data_q;
  logic [127:0] next_acc_iv_d;
  logic [127:0] next_acc_iv_q;
  logic         data_acc_wr;
  logic         iv_acc_wr;

  assign data_acc_wr = mul_out_valid && (out_meta.kind == SLOT_DATA) && !out_meta.last;
  assign iv_acc_wr   = mul_out_valid && (out_meta.kind == SLOT_IV) && !out_meta.last;

  // Value a lane accumulator holds after this edge
  function automatic logic [127:0] acc_after(logic [127:0] acc, logic wr, logic [127:0] prod);
    return wr ? prod : acc;
  endfunction

  // Lane after a taken block. After a last block the next block starts a hash and ignores the
  // accumulator, so the set change of a last block does not matter here.
  logic [LaneWidth-1:0] data_lane_take;
  logic [LaneWidth-1:0] iv_lane_take;
  logic                 iv_take;

  assign data_lane_take = lane_after(blk_first_i ? '0 : data_lane_q);
  assign iv_lane_take   = lane_after(lend_i.first ? '0 : iv_lane_q);
  assign iv_take        = lend_take && !lend_i.raw;

  always_comb begin : p_next_acc
    logic [127:0] data_hold;
    logic [127:0] data_move;
    logic [127:0] iv_hold;
    logic [127:0] iv_move;
    data_hold = acc_after(acc_q[data_set_q][data_lane_q], data_acc_wr &&
                          (out_meta.set == data_set_q) && (out_meta.lane == data_lane_q), mul_p);
    data_move = acc_after(acc_q[data_set_q][data_lane_take], data_acc_wr &&
                          (out_meta.set == data_set_q) && (out_meta.lane == data_lane_take),
                          mul_p);
    iv_hold   = acc_after(iv_acc_q[iv_lane_q], iv_acc_wr && (out_meta.lane == iv_lane_q), mul_p);
    iv_move   = acc_after(iv_acc_q[iv_lane_take], iv_acc_wr && (out_meta.lane == iv_lane_take),
                          mul_p);
    next_acc_data_d = blk_take ? data_move : data_hold;
    next_acc_iv_d   = iv_take ? iv_move : iv_hold;
  end

  always_ff @(posedge clk_i) begin
    if (blk_take || data_acc_wr) begin
      next_acc_data_q <= next_acc_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iv_take || iv_acc_wr) begin
      next_acc_iv_q <= next_acc_iv_d;
    end
  end

  assign prev_data = fwd_data ? mul_p : next_acc_data_q;
  assign prev_iv   = fwd_iv ? mul_p : next_acc_iv_q;
  assign data_wrap = !blk_first_i && data_wrap_q;
  assign iv_wrap   = !lend_i.raw && !lend_i.first && iv_wrap_q;

  // H power of the block: from the port for a first block, else from the hash's register
  always_comb begin : p_hpow_select
    hsel_q = '0;
    hsel_i = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (blk_pow_i == PowWidth'(j + 1)) begin
        hsel_q = hpow_q[j];
        hsel_i = hpow_i[j];
      end
    end
  end

  always_comb begin : p_operands
    if (lend_take) begin
      mul_a = lend_i.x ^ (iv_wrap ? prev_iv : '0);
      mul_b = lend_i.h;
    end else begin
      mul_a = blk_i ^ (data_wrap ? prev_data : '0);
      mul_b = blk_first_i ? hsel_i : hsel_q;
    end
  end

  jice_gf128_mul #(
    .MulStages(MulStages)
  ) u_mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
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
  // -----------------------------------------------------------------------------------------------
  logic [127:0] comb;
  logic         hash_valid_d;
  logic         hash_valid_q;
  logic [127:0] hash_q;
  logic         res_valid_d;
  logic         res_valid_q;
  logic [127:0] res_q;
  logic         res_id_q;

  always_comb begin : p_combine
    comb = mul_p;
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (out_meta.others[j]) begin
        comb = comb ^ ((out_meta.kind == SLOT_IV) ? iv_acc_q[j] : acc_q[out_meta.set][j]);
      end
    end
  end

  assign hash_valid_d = mul_out_valid && (out_meta.kind == SLOT_DATA) && out_meta.last;
  assign res_valid_d  = mul_out_valid &&
                        ((out_meta.kind == SLOT_RAW) || ((out_meta.kind == SLOT_IV) &&
                                                         out_meta.last));

  for (genvar j = 0; j < Lanes; j++) begin : g_acc
    logic iv_we;
    assign iv_we = iv_acc_wr && (out_meta.lane == LaneWidth'(j));
    always_ff @(posedge clk_i) begin
      if (iv_we) begin
        iv_acc_q[j] <= mul_p;
      end
    end
    for (genvar s = 0; s < NumSets; s++) begin : g_set
      logic we;
      assign we = data_acc_wr && (out_meta.set == 1'(s)) && (out_meta.lane == LaneWidth'(j));
      always_ff @(posedge clk_i) begin
        if (we) begin
          acc_q[s][j] <= mul_p;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_valid_q <= 1'b0;
      res_valid_q  <= 1'b0;
    end else begin
      hash_valid_q <= hash_valid_d;
      res_valid_q  <= res_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hash_valid_d) begin
      hash_q <= comb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_d) begin
      res_q    <= comb;
      res_id_q <= out_meta.id;
    end
  end

  assign hash_valid_o     = hash_valid_q;
  assign hash_o           = hash_q;
  assign lend_res_valid_o = res_valid_q;
  assign lend_res_o       = res_q;
  assign lend_res_id_o    = res_id_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef JICE_NO_ASSERT
  // Handshakes: payload stable while valid waits
  `JICE_ASSERT(BlkStable_A, blk_valid_i && !blk_ready_o |=> blk_valid_i && $stable
                            ({blk_i, blk_pow_i, blk_first_i, blk_last_i}))
  `JICE_ASSERT(HpowStable_A, hpow_valid_i && !hpow_ready_o |=> hpow_valid_i && $stable(hpow_i))
  `JICE_ASSERT(HpowWithFirst_A, hpow_take |-> blk_take && blk_first_i)
  `JICE_ASSERT(MetaValid_A, mul_out_valid == meta_vld_q[MulStages-1])
  if ((1 << LaneWidth) != Lanes) begin : g_lane_range
    `JICE_ASSERT(LaneRange_A, mul_in_valid |-> (ent_meta.lane <= LastLane))
  end

  // Tail powers: pow in 1..q, 1 exactly on the last block, counting down below q
  logic                data_open_q;
  logic [PowWidth-1:0] data_pow_q;
  logic                iv_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_open_q <= 1'b0;
      data_pow_q  <= '0;
      iv_open_q   <= 1'b0;
    end else begin
      if (blk_take) begin
        data_open_q <= !blk_last_i;
        data_pow_q  <= blk_pow_i;
      end
      if (lend_take && !lend_i.raw) begin
        iv_open_q <= !lend_i.last;
      end
    end
  end

  `JICE_ASSERT(PowRange_A,
               blk_valid_i |-> (blk_pow_i >= PowWidth'(1)) && (blk_pow_i <= PowWidth'(Lanes)))
  `JICE_ASSERT(PowLast_A, blk_valid_i && (Lanes > 1) |-> (blk_last_i == (blk_pow_i == 1)))
  logic pow_down;  // the power of a tail block is one below the previous block's
  assign pow_down = (blk_pow_i == data_pow_q - 1'b1);
  `JICE_ASSERT(PowCountDown_A,
               blk_valid_i && data_open_q && (data_pow_q < PowWidth'(Lanes)) |-> pow_down)
  `JICE_ASSERT(DataFraming_A, blk_valid_i |-> (blk_first_i == !data_open_q))
  `JICE_ASSERT(IvFraming_A, lend_valid_i && !lend_i.raw |-> (lend_i.first == !iv_open_q))

  // A lane's previous product has left the multiplier (or leaves now and is forwarded) before
  // the lane's next block of the same hash enters
  logic [Lanes-1:0] data_busy_q[NumSets];
  logic [Lanes-1:0] iv_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_busy_q <= '{default: '0};
      iv_busy_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        for (int unsigned j = 0; j < Lanes; j++) begin
          if (mul_in_valid && (ent_meta.kind == SLOT_DATA) && (ent_meta.set == 1'(s)) &&
              (ent_meta.lane == LaneWidth'(j))) begin
            data_busy_q[s][j] <= 1'b1;
          end else if (mul_out_valid && (out_meta.kind == SLOT_DATA) &&
                       (out_meta.set == 1'(s)) && (out_meta.lane == LaneWidth'(j))) begin
            data_busy_q[s][j] <= 1'b0;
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

  `JICE_ASSERT(DataAccReady_A,
               blk_take && data_wrap |-> (!data_busy_q[data_set_q][data_lane_q] || fwd_data))
  `JICE_ASSERT(IvAccReady_A, lend_take && iv_wrap |-> (!iv_busy_q[iv_lane_q] || fwd_iv))
  `JICE_ASSERT(NextAccData_A,
               data_open_q && data_wrap_q |-> (next_acc_data_q == acc_q[data_set_q][data_lane_q]))
  `JICE_ASSERT(NextAccIv_A, iv_open_q && iv_wrap_q |-> (next_acc_iv_q == iv_acc_q[iv_lane_q]))
  `JICE_ASSERT(
    WrapLane_A,
    mul_in_valid && ent_wrap |-> (ent_meta.lane == (lend_take ? iv_lane_q : data_lane_q)))
`endif

endmodule : jice_ghash
