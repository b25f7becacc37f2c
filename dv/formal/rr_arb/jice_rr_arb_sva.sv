// Concurrent SVA form of the jice_rr_arb properties of jice_rr_arb_fv.sv, for Verilator.
//
// Checker placed beside one jice_rr_arb instance (T = 8 bits): the same reference
// (lock, round-robin priority, per-input waiting counts) as the formal wrapper, the same
// properties written with |-> and |=>, and InHold_A on the stimulus (the valid/ready contract the
// formal proof assumes). Per-input properties are written over the whole vector: Verilator 5.052
// shares the sampled state of $past and |=> between the iterations of a generate loop.
// wait_hit_o pulses when an input transfers after the longest allowed wait (statistics).
module jice_rr_arb_sva #(
  parameter int unsigned N    = 2,
  parameter bit          Lock = 1'b0,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned CntWidth = $clog2(N + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [N-1:0]        in_valid_i,
  input  logic [N-1:0]        in_ready_i,
  input  logic [N-1:0][7:0]   in_data_i,
  input  logic [N-1:0]        in_last_i,
  input  logic                out_valid_i,
  input  logic                out_ready_i,
  input  logic [7:0]          out_data_i,
  input  logic [IdxWidth-1:0] out_idx_i,
  output logic                wait_hit_o
);

  logic                xfer;
  logic                grant_end;
  logic                any_valid;
  logic [N-1:0]        waiting;
  logic                lock_q;
  logic [IdxWidth-1:0] lock_idx_q;
  logic                prio_valid_q;
  logic [IdxWidth-1:0] prio_q;
  logic                stall_q;
  logic [CntWidth-1:0] wait_q  [N];
  logic [IdxWidth-1:0] rr_pick;
  logic                wait_ok;

  assign xfer      = out_valid_i && out_ready_i;
  assign grant_end = xfer && (!Lock || in_last_i[out_idx_i]);
  assign any_valid = |in_valid_i;
  assign waiting   = in_valid_i & ~in_ready_i;

  // First offered input at or after the reference priority
  always_comb begin
    int unsigned best;
    best    = N;
    rr_pick = prio_q;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned steps;  // steps from the priority to input i in round-robin order
      steps = (i >= 32'(prio_q)) ? i - 32'(prio_q) : i + N - 32'(prio_q);
      if (in_valid_i[i] && steps < best) begin
        best    = steps;
        rr_pick = IdxWidth'(i);
      end
    end
  end

  always_comb begin
    wait_ok    = 1'b1;
    wait_hit_o = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (32'(wait_q[i]) > N - 1) begin
        wait_ok = 1'b0;
      end
      if (32'(wait_q[i]) == N - 1 && in_ready_i[i]) begin
        wait_hit_o = 1'b1;
      end
    end
  end

  // Valid, data and last held on every input refused in the cycle before
  function automatic logic held_ok(logic [N-1:0] was_waiting, logic [N-1:0][7:0] was_data,
                                   logic [N-1:0] was_last);
    for (int unsigned i = 0; i < N; i++) begin
      if (was_waiting[i] &&
          !(in_valid_i[i] && in_data_i[i] == was_data[i] && in_last_i[i] == was_last[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q       <= 1'b0;
      lock_idx_q   <= '0;
      prio_valid_q <= 1'b0;
      prio_q       <= '0;
      stall_q      <= 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      stall_q <= out_valid_i && !out_ready_i;
      if (xfer && Lock && !in_last_i[out_idx_i]) begin
        lock_q     <= 1'b1;
        lock_idx_q <= out_idx_i;
      end else if (grant_end) begin
        lock_q       <= 1'b0;
        prio_valid_q <= 1'b1;
        prio_q       <= (32'(out_idx_i) == N - 1) ? '0 : out_idx_i + 1'b1;
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!waiting[i]) begin
          wait_q[i] <= '0;
        end else if (grant_end && 32'(out_idx_i) != i && 32'(wait_q[i]) != N) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // verilog_format: off  (one clause of a property per line)
  InHold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting != '0 |=> held_ok($past(waiting), $past(in_data_i), $past(in_last_i)))
    else $error("%m: stimulus broke the valid/ready contract");

  ReadyOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(in_ready_i))
    else $error("%m: more than one in_ready_o");

  ReadyOnTransfer_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_i == (xfer ? (N'(1) << out_idx_i) : '0))
    else $error("%m: in_ready_o %b without the transfer of that input", in_ready_i);

  IdxRange_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(out_idx_i) < N)
    else $error("%m: out_idx_o out of range");

  GrantNeedsRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i |-> in_valid_i[out_idx_i])
    else $error("%m: grant without request");

  OutData_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i |-> out_data_i == in_data_i[out_idx_i])
    else $error("%m: output payload is not the granted input's");

  WorkConserving_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_valid && !lock_q |-> out_valid_i)
    else $error("%m: an input is offered but nothing is granted");

  OutStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && !out_ready_i |=> out_valid_i && $stable(out_idx_i) && $stable(out_data_i))
    else $error("%m: output changed while valid and not taken");

  LockHolds_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_q && out_valid_i |-> out_idx_i == lock_idx_q)
    else $error("%m: grant left input %0d inside its packet", lock_idx_q);

  RoundRobin_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prio_valid_q && !stall_q && !lock_q && any_valid |-> out_idx_i == rr_pick)
    else $error("%m: grant %0d, round-robin order gives %0d", out_idx_i, rr_pick);

  WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_ok)
    else $error("%m: an input waited for more than N - 1 grants of others");
  // verilog_format: on

endmodule : jice_rr_arb_sva
