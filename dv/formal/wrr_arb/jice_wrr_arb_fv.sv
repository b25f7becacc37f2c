// Formal wrapper of jice_wrr_arb for SymbiYosys through the read_slang frontend.
//
// Every input is free, the weights included (they may change on any cycle); the only assumption
// is reset in the first cycle. W(i) = max(weight_i[i], 1). The reference keeps the requester of
// the last accepted grant, the accepted grants of its current turn, and the grant held from the
// last cycle (valid, not accepted) with its turn decision. A grant continues the holder's turn
// when it goes to the holder while the turn is below W, decided in the cycle the grant is first
// given; a held grant keeps that decision. Assertions, one expression each ($past instead of
// |=>): gnt_o is one-hot and matches gnt_idx_o and gnt_valid_o; no grant without a request; a
// grant whenever any requester requests; a held grant stays while its requester requests;
// otherwise the holder keeps the grant while it requests and its turn is below W, or the grant
// goes to the next requester in round-robin order after the holder (the holder itself last); a
// requester that keeps requesting sees at most (N - 1) * (2^WeightWidth - 1) accepted grants of
// others before its own. CheckStable = 1 adds the claim of the cell's header on the outputs
// alone: the grant stays while not accepted and the granted requester keeps requesting.
// jice_wrr_arb_sva.sv holds the same properties as concurrent SVA for Verilator.
module jice_wrr_arb_fv #(
  parameter int unsigned N           = 3,
  parameter int unsigned WeightWidth = 2,
  parameter bit          CheckStable = 1'b0,
  localparam int unsigned IdxWidth    = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned MaxWait     = (N - 1) * ((2 ** WeightWidth) - 1),
  localparam int unsigned WaitWidth   = $clog2(MaxWait + 2)
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic [N-1:0]                   req_i,
  input logic [N-1:0][WeightWidth-1:0]  weight_i,
  input logic                           gnt_accept_i
);

  logic [WeightWidth-1:0] weight[N];
  logic [N-1:0]           gnt;
  logic [IdxWidth-1:0]    gnt_idx;
  logic                   gnt_valid;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      weight[i] = weight_i[i];
    end
  end

  jice_wrr_arb #(
    .N          (N),
    .WeightWidth(WeightWidth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req_i),
    .weight_i    (weight),
    .gnt_o       (gnt),
    .gnt_idx_o   (gnt_idx),
    .gnt_valid_o (gnt_valid),
    .gnt_accept_i(gnt_accept_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------------
  // The initializer marks the first cycle of the proof (formal only; no hardware relies on it)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reference: holder of the last accepted grant, grants in its turn, held grant, waiting counts
  // ---------------------------------------------------------------------------------------------
  logic                   accept;
  logic                   held_valid_d;
  logic                   held_valid_q;
  logic [IdxWidth-1:0]    held_idx_d;
  logic [IdxWidth-1:0]    held_idx_q;
  logic                   held_cont_d;
  logic                   held_cont_q;
  logic                   held_exp;
  logic                   cont_exp;
  logic                   last_valid_d;
  logic                   last_valid_q;
  logic [IdxWidth-1:0]    last_d;
  logic [IdxWidth-1:0]    last_q;
  logic [WeightWidth-1:0] turn_d;
  logic [WeightWidth-1:0] turn_q;
  logic [WeightWidth-1:0] last_w;
  logic                   keep_exp;
  logic [IdxWidth-1:0]    rr_next;
  logic [WaitWidth-1:0]   wait_d[N];
  logic [WaitWidth-1:0]   wait_q[N];

  assign accept   = gnt_valid && gnt_accept_i;
  assign last_w   = (weight_i[last_q] == '0) ? WeightWidth'(1) : weight_i[last_q];
  assign keep_exp = last_valid_q && req_i[last_q] && (turn_q < last_w);
  assign held_exp = held_valid_q && req_i[held_idx_q];
  // Turn decision of the current grant: kept from the cycle a held grant was first given
  assign cont_exp = held_exp ? held_cont_q : keep_exp;

  // First requester after the holder, the holder itself last
  always_comb begin
    int unsigned best;
    best    = N + 1;
    rr_next = last_q;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned steps;  // steps from the holder to requester i, the holder itself N
      steps = (i > 32'(last_q)) ? i - 32'(last_q) : i + N - 32'(last_q);
      if (req_i[i] && steps < best) begin
        best    = steps;
        rr_next = IdxWidth'(i);
      end
    end
  end

  always_comb begin
    last_valid_d = last_valid_q;
    last_d       = last_q;
    turn_d       = turn_q;
    if (accept) begin
      last_valid_d = 1'b1;
      last_d       = gnt_idx;
      if (cont_exp) begin
        turn_d = turn_q + 1'b1;
      end else begin
        turn_d = WeightWidth'(1);
      end
    end
  end

  always_comb begin
    held_valid_d = gnt_valid && !gnt_accept_i;
    held_idx_d   = held_idx_q;
    held_cont_d  = held_cont_q;
    if (held_valid_d) begin
      held_idx_d  = gnt_idx;
      held_cont_d = cont_exp;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wait_d[i] = wait_q[i];
      if (!req_i[i] || (accept && 32'(gnt_idx) == i)) begin
        wait_d[i] = '0;
      end else if (accept && 32'(wait_q[i]) <= MaxWait) begin
        wait_d[i] = wait_q[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_q       <= '0;
      turn_q       <= '0;
      held_valid_q <= 1'b0;
      held_idx_q   <= '0;
      held_cont_q  <= 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      last_valid_q <= last_valid_d;
      last_q       <= last_d;
      turn_q       <= turn_d;
      held_valid_q <= held_valid_d;
      held_idx_q   <= held_idx_d;
      held_cont_q  <= held_cont_d;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= wait_d[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  // verilog_format: off  (one clause of a property per line)
  GntOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt & (gnt - 1'b1)) == '0);

  GntMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt == (gnt_valid ? (N'(1) << gnt_idx) : '0));

  GntNeedsRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt & ~req_i) == '0);

  GntWhenRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid == (req_i != '0));

  Hold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_exp || (gnt_valid && gnt_idx == held_idx_q));

  Keep_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(!held_exp && keep_exp) || gnt_idx == last_q);

  Rotate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(!held_exp && last_valid_q && !keep_exp && req_i != '0) || gnt_idx == rr_next);

  for (genvar i = 0; i < N; i++) begin : g_wait
    WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wait_q[i]) <= MaxWait);
  end

  if (CheckStable) begin : g_stable
    logic gnt_wait;  // grant valid and not accepted outside reset
    assign gnt_wait = rst_ni && gnt_valid && !gnt_accept_i;

    GntStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !($past(gnt_wait) && req_i[$past(gnt_idx)]) || gnt_idx == $past(gnt_idx));
  end

  // Reachability (cover runs)
  WaitMax_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wait_q[0]) == MaxWait && accept && gnt_idx == '0);

  FullTurn_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    turn_q == '1 && req_i == '1 && accept);

  HeldTurnEnd_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    held_exp && !held_cont_q && gnt_idx == last_q && req_i == '1 && accept);
  // verilog_format: on

endmodule : jice_wrr_arb_fv
