// Random-stimulus run of the jice_wrr_arb properties as concurrent SVA, N = 3, WeightWidth = 2.
//
// A jice_wrr_arb_sva checker holds the properties of jice_wrr_arb_fv.sv written with |-> and
// |=>. A requester raises its request at random, keeps it until an accepted grant (then keeps
// requesting with some probability) and rarely drops it unserved. Weights 0 to 3 change per
// phase, and in some phases on any cycle; gnt_accept_i comes at random while a grant is valid.
// Resets come in the middle of traffic (asynchronous assertion). A watchdog fails the test when
// requests see no accepted grant for StallLimit cycles.
// Plusargs: +seed=N, +cycles=N, +check_stable (adds the header's grant stability claim).
// Prints TEST PASSED when no assertion failed and the run accepted MinAccepts grants, filled a
// turn of weight 3, accepted a held grant that starts a new turn of the holder and had a
// requester wait at least MinLongWait accepted grants of others.
module tb_jice_wrr_arb_sva;

  localparam int unsigned N = 3;
  localparam int unsigned WeightWidth = 2;
  localparam int unsigned IdxWidth = 2;
  localparam int unsigned WaitWidth = 3;
  localparam int unsigned StallLimit = 1000;
  localparam int unsigned MinAccepts = 1000;
  localparam int unsigned MinLongWait = 5;

  typedef logic [WeightWidth-1:0] weight_t;

  logic        clk_i;
  logic        rst_ni;
  logic        run;  // low until the first reset is released: clears the statistics
  int unsigned seed;
  int unsigned cycles;
  int unsigned n_resets;
  logic        check_stable;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [N-1:0]             req;
  logic [N-1:0][WeightWidth-1:0] weight_vec;
  weight_t                  weight     [N];
  logic [N-1:0]             gnt;
  logic [IdxWidth-1:0]      gnt_idx;
  logic                     gnt_valid;
  logic                     gnt_accept;
  logic                     accept_en;
  logic                     turn_full;
  logic                     held_self;
  logic [WaitWidth-1:0]     wait_max;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      weight[i] = weight_vec[i];
    end
  end

  assign gnt_accept = gnt_valid && accept_en;

  jice_wrr_arb #(
    .N          (N),
    .WeightWidth(WeightWidth)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (req),
    .weight_i    (weight),
    .gnt_o       (gnt),
    .gnt_idx_o   (gnt_idx),
    .gnt_valid_o (gnt_valid),
    .gnt_accept_i(gnt_accept)
  );

  jice_wrr_arb_sva #(
    .N          (N),
    .WeightWidth(WeightWidth)
  ) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (req),
    .weight_i      (weight_vec),
    .gnt_i         (gnt),
    .gnt_idx_i     (gnt_idx),
    .gnt_valid_i   (gnt_valid),
    .gnt_accept_i  (gnt_accept),
    .check_stable_i(check_stable),
    .turn_full_o   (turn_full),
    .held_self_o   (held_self),
    .wait_max_o    (wait_max)
  );

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  int unsigned pct_req;
  int unsigned pct_accept;
  bit          weight_churn;
  int unsigned phase_left;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req          <= '0;
      weight_vec   <= '0;
      accept_en    <= 1'b0;
      pct_req      <= 50;
      pct_accept   <= 50;
      weight_churn <= 1'b0;
      phase_left   <= 0;
    end else begin
      if (phase_left == 0) begin
        pct_req      <= 10 * $urandom_range(10, 1);
        pct_accept   <= 10 * $urandom_range(10, 1);
        weight_churn <= ($urandom_range(3, 0) == 0);
        phase_left   <= $urandom_range(400, 40);
        for (int unsigned i = 0; i < N; i++) begin
          weight_vec[i] <= weight_t'($urandom());
        end
      end else begin
        phase_left <= phase_left - 1;
        if (weight_churn) begin
          for (int unsigned i = 0; i < N; i++) begin
            if ($urandom_range(7, 0) == 0) begin
              weight_vec[i] <= weight_t'($urandom());
            end
          end
        end
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i]) begin
          req[i] <= ($urandom_range(99, 0) < pct_req);
        end else if (gnt_accept && 32'(gnt_idx) == i) begin
          req[i] <= ($urandom_range(99, 0) < pct_req);
        end else if ($urandom_range(199, 0) == 0) begin
          req[i] <= 1'b0;
        end
      end
      accept_en <= ($urandom_range(99, 0) < pct_accept);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Watchdog and run statistics
  // ---------------------------------------------------------------------------------------------
  int unsigned n_accept;
  int unsigned n_turn_full;
  int unsigned n_held_self;
  int unsigned longest_wait;
  int unsigned stall;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall <= 0;
    end else begin
      stall <= (req != '0 && !gnt_accept) ? stall + 1 : 0;
      if (stall > StallLimit) begin
        $display("TEST FAILED: requests without an accepted grant for %0d cycles", stall);
        $finish;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!run) begin
      n_accept     <= 0;
      n_turn_full  <= 0;
      n_held_self  <= 0;
      longest_wait <= 0;
    end else if (rst_ni) begin
      n_accept    <= n_accept + 32'(gnt_accept);
      n_turn_full <= n_turn_full + 32'(turn_full);
      n_held_self <= n_held_self + 32'(held_self);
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
    check_stable = $test$plusargs("check_stable");
    void'($urandom(seed));
    reset_and_run(cycles, 3000);
    $display("%0d cycles, %0d resets in traffic, %0d accepted grants, %0d full turns", cycles,
             n_resets, n_accept, n_turn_full);
    $display("%0d accepted held grants starting a new turn of the holder", n_held_self);
    $display("longest wait: %0d accepted grants of others", longest_wait);
    if (n_accept >= MinAccepts && n_turn_full > 0 && n_held_self > 0 &&
        longest_wait >= MinLongWait) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: the run missed its accept count, a full turn, a held new turn or a",
               " long wait");
    end
    $finish;
  end

endmodule : tb_jice_wrr_arb_sva
