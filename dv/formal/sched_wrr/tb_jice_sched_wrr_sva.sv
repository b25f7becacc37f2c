// Random-stimulus run of the jice_sched_wrr properties as concurrent SVA (parameter N, set by
// the test with -GN=...).
//
// A jice_sched_wrr_sva checker holds the properties of jice_sched_wrr_fv.sv written with |-> and
// |=>; the cell's own assertions run too. Each queue gets work (descriptors not yet handed over)
// at random; a queue with work has a landed descriptor after a random read latency, keeps it
// until a hand-over, which takes one descriptor (the next one has often landed already), and
// rarely loses it (a flush). Weights 0 to 15
// change per phase, and in some phases on any cycle; gnt_accept_i comes at random while a grant
// is valid. Resets come in the middle of traffic. A watchdog fails the test when landed
// descriptors see no accepted grant for StallLimit cycles.
// Plusargs: +seed=N, +cycles=N. Prints TEST PASSED when no assertion failed and the run accepted
// MinAccepts grants, ended MinRounds rounds, gave a queue a full turn of weight 15, accepted a
// held grant while another queue was a candidate and had a queue wait at least MinLongWait
// accepted grants of others.
module tb_jice_sched_wrr_sva #(
  parameter int unsigned N = 3
);

  localparam int unsigned WeightWidth = 4;
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MaxWait = (N > 1) ? 15 * (2 * N - 3) : 0;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 2);
  localparam int unsigned StallLimit = 2000;
  localparam int unsigned MinAccepts = 5000;
  localparam int unsigned MinRounds = 100;
  localparam int unsigned MinLongWait = 2 * 15;

  typedef logic [WeightWidth-1:0] weight_t;

  logic        clk_i;
  logic        rst_ni;
  logic        run;  // low until the first reset is released: clears the statistics
  int unsigned seed;
  int unsigned cycles;
  int unsigned n_resets;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [N-1:0]                  work;
  logic [N-1:0]                  landed;
  logic [N-1:0][WeightWidth-1:0] weight_vec;
  weight_t                       weight    [N];
  logic [N-1:0]                  gnt;
  logic [IdxWidth-1:0]           gnt_idx;
  logic                          gnt_valid;
  logic                          gnt_accept;
  logic                          accept_en;
  weight_t                       credit    [N];
  logic [N-1:0][WeightWidth-1:0] credit_vec;
  logic                          round_end;
  logic                          full_turn;
  logic                          held_accept;
  logic [WaitWidth-1:0]          wait_max;

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      weight[q]     = weight_vec[q];
      credit_vec[q] = credit[q];
    end
  end

  assign gnt_accept = gnt_valid && accept_en;

  jice_sched_wrr #(
    .N(N)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .landed_i    (landed),
    .work_i      (work),
    .weight_i    (weight),
    .gnt_o       (gnt),
    .gnt_idx_o   (gnt_idx),
    .gnt_valid_o (gnt_valid),
    .gnt_accept_i(gnt_accept),
    .credit_o    (credit)
  );

  jice_sched_wrr_sva #(
    .N(N)
  ) u_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .landed_i     (landed),
    .work_i       (work),
    .weight_i     (weight_vec),
    .gnt_i        (gnt),
    .gnt_idx_i    (gnt_idx),
    .gnt_valid_i  (gnt_valid),
    .gnt_accept_i (gnt_accept),
    .credit_i     (credit_vec),
    .round_end_o  (round_end),
    .full_turn_o  (full_turn),
    .held_accept_o(held_accept),
    .wait_max_o   (wait_max)
  );

  // ---------------------------------------------------------------------------------------------
  // Stimulus: descriptors per queue (work), landing after a random latency, taken by a hand-over
  // ---------------------------------------------------------------------------------------------
  int unsigned pct_work;
  int unsigned pct_accept;
  int unsigned max_latency;
  bit          weight_churn;
  int unsigned phase_left;
  int unsigned pending   [N];  // descriptors of the queue not yet handed over
  int unsigned land_wait [N];  // cycles until the next descriptor lands

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work         <= '0;
      landed       <= '0;
      weight_vec   <= '0;
      accept_en    <= 1'b0;
      pct_work     <= 50;
      pct_accept   <= 50;
      max_latency  <= 4;
      weight_churn <= 1'b0;
      phase_left   <= 0;
      for (int unsigned q = 0; q < N; q++) begin
        pending[q]   <= 0;
        land_wait[q] <= 0;
      end
    end else begin
      if (phase_left == 0) begin
        pct_work     <= 10 * $urandom_range(10, 1);
        pct_accept   <= 10 * $urandom_range(10, 1);
        max_latency  <= ($urandom_range(3, 0) == 0) ? 60 : $urandom_range(6, 0);
        weight_churn <= ($urandom_range(3, 0) == 0);
        phase_left   <= $urandom_range(600, 60);
        for (int unsigned q = 0; q < N; q++) begin
          // weight 15 more often, so that full turns occur
          weight_vec[q] <= ($urandom_range(3, 0) == 0) ? weight_t'(15) : weight_t'($urandom());
        end
      end else begin
        phase_left <= phase_left - 1;
        if (weight_churn) begin
          for (int unsigned q = 0; q < N; q++) begin
            if ($urandom_range(7, 0) == 0) begin
              weight_vec[q] <= weight_t'($urandom());
            end
          end
        end
      end
      for (int unsigned q = 0; q < N; q++) begin
        int unsigned p;
        bit          l;
        p = pending[q];
        l = landed[q];
        if (gnt_accept && 32'(gnt_idx) == q) begin
          // the next descriptor has often landed already (a read brings several)
          p--;
          l = ($urandom_range(3, 0) != 0);
          land_wait[q] <= $urandom_range(max_latency, 0);
        end else if (l && $urandom_range(499, 0) == 0) begin
          p = 0;  // flush: the queue's descriptors are dropped
          l = 1'b0;
        end else if (!l && p > 0) begin
          if (land_wait[q] == 0) begin
            l = 1'b1;
          end else begin
            land_wait[q] <= land_wait[q] - 1;
          end
        end
        if (p < 4 && $urandom_range(99, 0) < pct_work) begin
          if (p == 0) land_wait[q] <= $urandom_range(max_latency, 0);
          p++;
        end
        pending[q] <= p;
        work[q]    <= (p > 0);
        landed[q]  <= l && (p > 0);
      end
      accept_en <= ($urandom_range(99, 0) < pct_accept);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Watchdog and run statistics
  // ---------------------------------------------------------------------------------------------
  int unsigned n_accept;
  int unsigned n_round_end;
  int unsigned n_full_turn;
  int unsigned n_held_accept;
  int unsigned longest_wait;
  int unsigned stall;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall <= 0;
    end else begin
      stall <= (landed != '0 && !gnt_accept) ? stall + 1 : 0;
      if (stall > StallLimit) begin
        $display("TEST FAILED: landed descriptors without an accepted grant for %0d cycles", stall);
        $finish;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!run) begin
      n_accept      <= 0;
      n_round_end   <= 0;
      n_full_turn   <= 0;
      n_held_accept <= 0;
      longest_wait  <= 0;
    end else if (rst_ni) begin
      n_accept      <= n_accept + 32'(gnt_accept);
      n_round_end   <= n_round_end + 32'(round_end);
      n_full_turn   <= n_full_turn + 32'(full_turn);
      n_held_accept <= n_held_accept + 32'(held_accept);
      if (32'(wait_max) > longest_wait) begin
        longest_wait <= 32'(wait_max);
      end
    end
  end

  `include "jice_sva_tb_reset.svh"

  // ---------------------------------------------------------------------------------------------
  // Reset and run
  // ---------------------------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    reset_and_run(cycles, 10000);
    $display("N = %0d: %0d cycles, %0d resets in traffic, %0d accepted grants, %0d round ends", N,
             cycles, n_resets, n_accept, n_round_end);
    $display("%0d full turns of weight 15, %0d held grants accepted with another candidate",
             n_full_turn, n_held_accept);
    $display("longest wait: %0d accepted grants of others (bound %0d)", longest_wait, MaxWait);
    if (n_accept >= MinAccepts && n_round_end >= MinRounds && n_full_turn > 0 &&
        n_held_accept > 0 && longest_wait >= MinLongWait) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: the run missed its accept or round count, a full turn, a held grant",
               " or a long wait");
    end
    $finish;
  end

endmodule : tb_jice_sched_wrr_sva
