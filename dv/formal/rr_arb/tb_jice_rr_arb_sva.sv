// Random-stimulus run of the jice_rr_arb properties as concurrent SVA, N = 2 and 3, Lock 0 and 1.
//
// Each instance has a jice_rr_arb_sva checker: the properties of jice_rr_arb_fv.sv written with
// |-> and |=>. Every input offers words of packets (in_last_i on about one word in three) under
// the valid/ready contract (checked by InHold_A); the traffic mix and the output backpressure
// change per phase; resets come in the middle of traffic (asynchronous assertion). A watchdog
// fails the test when an instance has an offered input and no transfer for StallLimit cycles.
// Plusargs: +seed=N, +cycles=N. Prints TEST PASSED when no assertion failed and every instance
// moved MinXfers words, saw an input served after the longest allowed wait, and (Lock = 1) kept
// a packet together while another input waited.
module tb_jice_rr_arb_sva;

  localparam int unsigned NumDut = 4;
  localparam int unsigned StallLimit = 1000;
  localparam int unsigned MinXfers = 1000;

  typedef logic [7:0] data_t;

  logic              clk_i;
  logic              rst_ni;
  logic              run;  // low until the first reset is released: clears the statistics
  logic [NumDut-1:0] inst_ok;
  int unsigned       seed;
  int unsigned       cycles;
  int unsigned       n_resets;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Instance g: N = 2 for g < 2, else 3; Lock for odd g
  for (genvar g = 0; g < NumDut; g++) begin : g_dut
    localparam int unsigned N = (g < 2) ? 2 : 3;
    localparam bit Lock = (g == 1) || (g == 3);
    localparam int unsigned IdxWidth = $clog2(N);

    logic [N-1:0]        in_valid;
    logic [N-1:0]        in_ready;
    logic [N-1:0][7:0]   in_data_vec;
    data_t               in_data     [N];
    logic [N-1:0]        in_last;
    logic                out_valid;
    logic                out_ready;
    data_t               out_data;
    logic [IdxWidth-1:0] out_idx;
    logic                wait_hit;

    always_comb begin
      for (int unsigned i = 0; i < N; i++) begin
        in_data[i] = in_data_vec[i];
      end
    end

    jice_rr_arb #(
      .N   (N),
      .T   (data_t),
      .Lock(Lock)
    ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .in_last_i  (in_last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .out_idx_o  (out_idx)
    );

    jice_rr_arb_sva #(
      .N   (N),
      .Lock(Lock)
    ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_i (in_ready),
      .in_data_i  (in_data_vec),
      .in_last_i  (in_last),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready),
      .out_data_i (out_data),
      .out_idx_i  (out_idx),
      .wait_hit_o (wait_hit)
    );

    // -------------------------------------------------------------------------------------------
    // Stimulus: per input a new offer only after its transfer or an idle cycle
    // -------------------------------------------------------------------------------------------
    int unsigned pct_valid;
    int unsigned pct_ready;
    int unsigned phase_left;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid    <= '0;
        in_data_vec <= '0;
        in_last     <= '0;
        out_ready   <= 1'b0;
        pct_valid   <= 50;
        pct_ready   <= 50;
        phase_left  <= 0;
      end else begin
        if (phase_left == 0) begin
          pct_valid  <= 10 * $urandom_range(10, 1);
          pct_ready  <= 10 * $urandom_range(10, 1);
          phase_left <= $urandom_range(200, 20);
        end else begin
          phase_left <= phase_left - 1;
        end
        for (int unsigned i = 0; i < N; i++) begin
          if (!in_valid[i] || in_ready[i]) begin
            in_valid[i]    <= ($urandom_range(99, 0) < pct_valid);
            in_data_vec[i] <= data_t'($urandom());
            in_last[i]     <= ($urandom_range(2, 0) == 0);
          end
        end
        out_ready <= ($urandom_range(99, 0) < pct_ready);
      end
    end

    // -------------------------------------------------------------------------------------------
    // Watchdog and run statistics
    // -------------------------------------------------------------------------------------------
    int unsigned n_xfer;
    int unsigned n_wait_hit;
    int unsigned n_lock_block;  // packet words moved while another input waited
    int unsigned stall;
    logic        in_packet_q;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall       <= 0;
        in_packet_q <= 1'b0;
      end else begin
        stall <= (in_valid != '0 && !(out_valid && out_ready)) ? stall + 1 : 0;
        if (stall > StallLimit) begin
          $display("TEST FAILED: %m has an offered input and no transfer for %0d cycles", stall);
          $finish;
        end
        if (out_valid && out_ready) begin
          in_packet_q <= Lock && !in_last[out_idx];
        end
      end
    end

    always @(posedge clk_i) begin
      if (!run) begin
        n_xfer       <= 0;
        n_wait_hit   <= 0;
        n_lock_block <= 0;
      end else if (rst_ni) begin
        n_xfer       <= n_xfer + 32'(out_valid && out_ready);
        n_wait_hit   <= n_wait_hit + 32'(wait_hit);
        n_lock_block <= n_lock_block +
                        32'(in_packet_q && out_valid && out_ready &&
                            (in_valid & ~in_ready) != '0);
      end
    end

    assign inst_ok[g] = (n_xfer >= MinXfers) && (n_wait_hit > 0) && (!Lock || n_lock_block > 0);
  end

  `include "jice_sva_tb_reset.svh"

  // ---------------------------------------------------------------------------------------------
  // Reset and run
  // ---------------------------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    reset_and_run(cycles, 3000);
    for (int unsigned g = 0; g < NumDut; g++) begin
      if (inst_ok[g]) begin
        $display("rr_arb N %0d Lock %0d: exercised", (g < 2) ? 2 : 3, g & 1);
      end else begin
        $display("rr_arb N %0d Lock %0d: NOT exercised", (g < 2) ? 2 : 3, g & 1);
      end
    end
    $display("%0d cycles, %0d resets in traffic", cycles, n_resets);
    if (inst_ok == '1) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: an instance missed its transfer count, longest wait or packet lock");
    end
    $finish;
  end

endmodule : tb_jice_rr_arb_sva
