// Concurrent SVA form of the jice_wrr_arb properties of jice_wrr_arb_fv.sv, for Verilator.
//
// Checker placed beside one jice_wrr_arb instance: the same reference (holder of the last
// accepted grant, grants of its turn, the grant held from the last cycle with its turn decision,
// per-requester waiting counts) as the formal wrapper and the same properties written with |->
// and |=>. check_stable_i enables GntStable_A, the claim of the cell's header on the outputs
// alone (the grant stays while not accepted and the granted requester keeps requesting).
// AcceptWithGrant_A checks the stimulus. Per-requester properties are written over the whole
// vector: Verilator 5.052 shares the sampled state of $past and |=> between the iterations of a
// generate loop. turn_full_o pulses on an accepted grant that fills a turn of the largest
// weight; held_self_o pulses on an accepted held grant that starts a new turn of the holder;
// wait_max_o is the longest wait (statistics).
module jice_wrr_arb_sva #(
  parameter int unsigned N           = 3,
  parameter int unsigned WeightWidth = 2,
  localparam int unsigned IdxWidth   = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned MaxWeight  = (2 ** WeightWidth) - 1,
  localparam int unsigned MaxWait    = (N - 1) * MaxWeight,
  localparam int unsigned WaitWidth  = $clog2(MaxWait + 2)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [N-1:0]                  req_i,
  input  logic [N-1:0][WeightWidth-1:0] weight_i,
  input  logic [N-1:0]                  gnt_i,
  input  logic [IdxWidth-1:0]           gnt_idx_i,
  input  logic                          gnt_valid_i,
  input  logic                          gnt_accept_i,
  input  logic                          check_stable_i,
  output logic                          turn_full_o,
  output logic                          held_self_o,
  output logic [WaitWidth-1:0]          wait_max_o
);

  logic                   accept;
  logic                   last_valid_q;
  logic [IdxWidth-1:0]    last_q;
  logic [WeightWidth-1:0] turn_q;
  logic [WeightWidth-1:0] last_w;
  logic                   keep_exp;
  logic                   held_valid_q;
  logic [IdxWidth-1:0]    held_idx_q;
  logic                   held_cont_q;
  logic                   held_exp;
  logic                   cont_exp;
  logic [IdxWidth-1:0]    rr_next;
  logic [WaitWidth-1:0]   wait_q[N];
  logic                   wait_ok;

  assign accept      = gnt_valid_i && gnt_accept_i;
  assign last_w      = (weight_i[last_q] == '0) ? WeightWidth'(1) : weight_i[last_q];
  assign keep_exp    = last_valid_q && req_i[last_q] && (turn_q < last_w);
  assign held_exp    = held_valid_q && req_i[held_idx_q];
  // Turn decision of the current grant: kept from the cycle a held grant was first given
  assign cont_exp    = held_exp ? held_cont_q : keep_exp;
  assign turn_full_o = accept && cont_exp && turn_q == WeightWidth'(MaxWeight - 1);
  assign held_self_o = accept && held_exp && !held_cont_q && gnt_idx_i == last_q;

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
    wait_ok    = 1'b1;
    wait_max_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (32'(wait_q[i]) > MaxWait) begin
        wait_ok = 1'b0;
      end
      if (wait_q[i] > wait_max_o) begin
        wait_max_o = wait_q[i];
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
      if (accept) begin
        last_valid_q <= 1'b1;
        last_q       <= gnt_idx_i;
        if (cont_exp) begin
          turn_q <= turn_q + 1'b1;
        end else begin
          turn_q <= WeightWidth'(1);
        end
      end
      held_valid_q <= gnt_valid_i && !gnt_accept_i;
      if (gnt_valid_i && !gnt_accept_i) begin
        held_idx_q  <= gnt_idx_i;
        held_cont_q <= cont_exp;
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (accept && 32'(gnt_idx_i) == i)) begin
          wait_q[i] <= '0;
        end else if (accept && 32'(wait_q[i]) <= MaxWait) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // verilog_format: off  (one clause of a property per line)
  AcceptWithGrant_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_accept_i |-> gnt_valid_i)
    else $error("%m: stimulus accepted without a grant");

  GntOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(gnt_i))
    else $error("%m: more than one grant");

  GntMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_i == (gnt_valid_i ? (N'(1) << gnt_idx_i) : '0))
    else $error("%m: gnt_o %b does not match gnt_idx_o and gnt_valid_o", gnt_i);

  GntNeedsRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt_i & ~req_i) == '0)
    else $error("%m: grant without request");

  GntWhenRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid_i == (req_i != '0))
    else $error("%m: requests without a grant");

  Hold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_exp |-> gnt_valid_i && gnt_idx_i == held_idx_q)
    else $error("%m: held grant of %0d moved to %0d before it was accepted", held_idx_q,
                gnt_idx_i);

  Keep_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_exp && keep_exp |-> gnt_idx_i == last_q)
    else $error("%m: requester %0d lost the grant after %0d of %0d", last_q, turn_q, last_w);

  Rotate_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_exp && last_valid_q && !keep_exp && req_i != '0 |-> gnt_idx_i == rr_next)
    else $error("%m: grant %0d, round-robin order after %0d gives %0d", gnt_idx_i, last_q,
                rr_next);

  WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_ok)
    else $error("%m: a requester waited for more than %0d accepted grants", MaxWait);

  GntStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_stable_i && gnt_valid_i && !gnt_accept_i |=>
    !req_i[$past(gnt_idx_i)] || $stable(gnt_idx_i))
    else $error("%m: grant moved from %0d to %0d before it was accepted", $past(gnt_idx_i),
                gnt_idx_i);
  // verilog_format: on

endmodule : jice_wrr_arb_sva
