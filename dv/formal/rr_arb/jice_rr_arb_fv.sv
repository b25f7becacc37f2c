// Formal wrapper of jice_rr_arb (T = logic [7:0]) for SymbiYosys through the read_slang frontend.
//
// Every input is free. Assumptions: reset in the first cycle; each input holds in_valid_i, data
// and last from a refused offer to its transfer (valid/ready contract). out_ready_i and later
// resets are unconstrained. A grant ends with a transfer (Lock = 0) or with a transfer with
// in_last_i (Lock = 1); the reference keeps the lock (transfer without last, Lock = 1), the
// round-robin priority after the last ended grant (the input after it) and, per input, the grants
// ended by other inputs while it waits. Assertions, one expression each ($past instead of |=>):
// in_ready_o is one-hot and set only for the granted input on a transfer; no grant without a
// request; the output is the granted input's payload and holds while valid and not taken; with
// no lock an offered input is always granted to someone; under a lock only the locked input is
// granted; outside a stall and a lock the grant is the first requester at or after the priority;
// a waiting input sees at most N - 1 grants of other inputs end before its own transfer.
// jice_rr_arb_sva.sv holds the same properties as concurrent SVA for Verilator.
module jice_rr_arb_fv #(
  parameter int unsigned N    = 2,
  parameter bit          Lock = 1'b0,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned CntWidth = $clog2(N + 1)
) (
  input logic                clk_i,
  input logic                rst_ni,
  // inputs
  input logic [N-1:0]        in_valid_i,
  input logic [N-1:0][7:0]   in_data_i,
  input logic [N-1:0]        in_last_i,
  // output
  input logic                out_ready_i
);

  typedef logic [7:0] data_t;

  data_t               in_data[N];
  logic [N-1:0]        in_ready;
  logic                out_valid;
  data_t               out_data;
  logic [IdxWidth-1:0] out_idx;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      in_data[i] = in_data_i[i];
    end
  end

  jice_rr_arb #(
    .N   (N),
    .T   (data_t),
    .Lock(Lock)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .in_last_i  (in_last_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .out_idx_o  (out_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] in_wait;  // offers refused outside reset: the producers must hold them
  logic         out_wait;  // output not taken outside reset: the cell must hold it

  assign in_wait  = {N{rst_ni}} & in_valid_i & ~in_ready;
  assign out_wait = rst_ni && out_valid && !out_ready_i;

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

  for (genvar i = 0; i < N; i++) begin : g_in_env
    InHold_M : assume property (@(posedge clk_i)
      !(rst_ni && $past(in_wait[i])) ||
      (in_valid_i[i] && in_data_i[i] == $past(in_data_i[i]) &&
       in_last_i[i] == $past(in_last_i[i])));
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reference: lock, round-robin priority, waiting counts
  // ---------------------------------------------------------------------------------------------
  logic                xfer;
  logic                grant_end;
  logic                lock_d;
  logic                lock_q;
  logic [IdxWidth-1:0] lock_idx_d;
  logic [IdxWidth-1:0] lock_idx_q;
  logic                prio_valid_d;
  logic                prio_valid_q;
  logic [IdxWidth-1:0] prio_d;
  logic [IdxWidth-1:0] prio_q;
  logic                stall_q;
  logic [CntWidth-1:0] wait_d[N];
  logic [CntWidth-1:0] wait_q[N];
  logic [IdxWidth-1:0] rr_pick;
  logic                any_valid;

  assign xfer      = out_valid && out_ready_i;
  assign grant_end = xfer && (!Lock || in_last_i[out_idx]);
  assign any_valid = |in_valid_i;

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
    lock_d       = lock_q;
    lock_idx_d   = lock_idx_q;
    prio_valid_d = prio_valid_q;
    prio_d       = prio_q;
    if (xfer && Lock && !in_last_i[out_idx]) begin
      lock_d     = 1'b1;
      lock_idx_d = out_idx;
    end else if (grant_end) begin
      lock_d       = 1'b0;
      prio_valid_d = 1'b1;
      prio_d       = (32'(out_idx) == N - 1) ? '0 : out_idx + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wait_d[i] = wait_q[i];
      if (!in_valid_i[i] || in_ready[i]) begin
        wait_d[i] = '0;
      end else if (grant_end && 32'(out_idx) != i && 32'(wait_q[i]) != N) begin
        wait_d[i] = wait_q[i] + 1'b1;
      end
    end
  end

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
      lock_q       <= lock_d;
      lock_idx_q   <= lock_idx_d;
      prio_valid_q <= prio_valid_d;
      prio_q       <= prio_d;
      stall_q      <= out_valid && !out_ready_i;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= wait_d[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  // verilog_format: off  (one clause of a property per line)
  ReadyOneHot_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_ready & (in_ready - 1'b1)) == '0);

  ReadyOnTransfer_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready == (xfer ? (N'(1) << out_idx) : '0));

  IdxRange_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(out_idx) < N);

  GrantNeedsRequest_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid || in_valid_i[out_idx]);

  OutData_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid || out_data == in_data_i[out_idx]);

  WorkConserving_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(any_valid && !lock_q) || out_valid);

  OutStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(out_wait) ||
    (out_valid && out_idx == $past(out_idx) && out_data == $past(out_data)));

  LockHolds_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_q && out_valid) || out_idx == lock_idx_q);

  RoundRobin_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(prio_valid_q && !stall_q && !lock_q && any_valid) || out_idx == rr_pick);

  for (genvar i = 0; i < N; i++) begin : g_in_prop
    WaitBound_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wait_q[i]) <= N - 1);
  end

  // Reachability (cover runs)
  WaitMax_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wait_q[0]) == N - 1 && in_ready[0]);

  StallSwitch_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    stall_q && xfer && 32'(out_idx) == N - 1 && in_valid_i[0]);

  if (Lock) begin : g_lock_cover
    LockBlocks_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
      lock_q && in_valid_i[0] && xfer && 32'(out_idx) == N - 1);
  end
  // verilog_format: on

endmodule : jice_rr_arb_fv
