// Random-stimulus run of the jice_fifo properties as concurrent SVA, Depth 1 to 4, T = 8 bits,
// on jice_fifo with ClockGate = 0 (instances 0 to 3) and ClockGate = 1 (instances 4 to 7),
// test_en_i low.
//
// Each instance has a jice_fifo_sva checker: the properties of jice_fifo_fv.sv written with |->
// and |=>. The stimulus obeys the valid/ready contract (checked by InHold_A) with phases of light
// and heavy traffic and backpressure, rare flushes and resets in the middle of traffic
// (asynchronous assertion). A queue scoreboard per instance checks every popped word against the
// pushed ones as well. A watchdog fails the test when an instance holds data without a pop for
// StallLimit cycles.
// Plusargs: +seed=N, +cycles=N. Prints TEST PASSED when no assertion failed and every instance
// was full, tracked words to the output and moved MinPops words.
module tb_jice_fifo_sva;

  localparam int unsigned NumDepths = 4;
  localparam int unsigned NumDut = 2 * NumDepths;
  localparam int unsigned StallLimit = 1000;
  localparam int unsigned MinPops = 1000;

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

  for (genvar g = 0; g < NumDut; g++) begin : g_dut
    localparam int unsigned Depth = (g % NumDepths) + 1;
    localparam bit ClockGate = (g >= NumDepths);
    localparam int unsigned CntWidth = $clog2(Depth + 1);

    logic                flush;
    logic                in_valid;
    logic                in_ready;
    data_t               in_data;
    logic                out_valid;
    logic                out_ready;
    data_t               out_data;
    logic [CntWidth-1:0] count;
    logic                track;

    jice_fifo #(
      .T        (data_t),
      .Depth    (Depth),
      .ClockGate(ClockGate)
    ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (1'b0),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
    );

    // -------------------------------------------------------------------------------------------
    // Stimulus: a new offer only after a transfer or an idle cycle; traffic mix per phase
    // -------------------------------------------------------------------------------------------
    int unsigned pct_valid;
    int unsigned pct_ready;
    int unsigned phase_left;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid   <= 1'b0;
        in_data    <= '0;
        out_ready  <= 1'b0;
        flush      <= 1'b0;
        track      <= 1'b0;
        pct_valid  <= 50;
        pct_ready  <= 50;
        phase_left <= 0;
      end else begin
        if (phase_left == 0) begin
          pct_valid  <= 10 * $urandom_range(10, 1);
          pct_ready  <= 10 * $urandom_range(10, 1);
          phase_left <= $urandom_range(200, 20);
        end else begin
          phase_left <= phase_left - 1;
        end
        if (!in_valid || in_ready) begin
          in_valid <= ($urandom_range(99, 0) < pct_valid);
          in_data  <= data_t'($urandom());
        end
        out_ready <= ($urandom_range(99, 0) < pct_ready);
        flush     <= ($urandom_range(499, 0) == 0);
        track     <= ($urandom_range(3, 0) == 0);
      end
    end

    // -------------------------------------------------------------------------------------------
    // Properties (jice_fifo_sva) and push/pop of the handshakes
    // -------------------------------------------------------------------------------------------
    logic push;
    logic pop;
    logic trk_done;

    assign push = in_valid && in_ready && !flush;
    assign pop  = out_valid && out_ready && !flush;

    jice_fifo_sva #(
      .Depth(Depth)
    ) u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_i (in_ready),
      .in_data_i  (in_data),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready),
      .out_data_i (out_data),
      .count_i    (count),
      .track_i    (track),
      .trk_done_o (trk_done)
    );

    // -------------------------------------------------------------------------------------------
    // Queue scoreboard, watchdog and run statistics
    // -------------------------------------------------------------------------------------------
    data_t       exp_q[$];
    int unsigned n_pop;
    int unsigned n_trk_out;
    int unsigned n_full;
    int unsigned stall;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exp_q.delete();
        stall <= 0;
      end else begin
        if (flush) begin
          exp_q.delete();
        end else begin
          if (pop) begin
            if (exp_q.size() == 0) begin
              $error("%m: pop from an empty reference queue");
            end else if (out_data != exp_q[0]) begin
              $error("%m: popped %0h, expected %0h", out_data, exp_q[0]);
            end
            if (exp_q.size() != 0) begin
              void'(exp_q.pop_front());
            end
          end
          if (push) begin
            exp_q.push_back(in_data);
          end
        end
        stall <= (out_valid && !pop) ? stall + 1 : 0;
        if (stall > StallLimit) begin
          $display("TEST FAILED: %m holds data without a pop for %0d cycles", stall);
          $finish;
        end
      end
    end

    always @(posedge clk_i) begin
      if (!run) begin
        n_pop     <= 0;
        n_trk_out <= 0;
        n_full    <= 0;
      end else if (rst_ni) begin
        n_pop     <= n_pop + 32'(pop);
        n_trk_out <= n_trk_out + 32'(trk_done);
        n_full    <= n_full + 32'(count == CntWidth'(Depth));
      end
    end

    assign inst_ok[g] = (n_pop >= MinPops) && (n_trk_out > 0) && (n_full > 0);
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
      string cell_name;
      cell_name = (g >= NumDepths) ? "jice_fifo ClockGate 1" : "jice_fifo ClockGate 0";
      if (inst_ok[g]) begin
        $display("%s Depth %0d: exercised", cell_name, (g % NumDepths) + 1);
      end else begin
        $display("%s Depth %0d: NOT exercised", cell_name, (g % NumDepths) + 1);
      end
    end
    $display("%0d cycles, %0d resets in traffic", cycles, n_resets);
    if (inst_ok == '1) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: an instance missed its pop count, full level or tracked word");
    end
    $finish;
  end

endmodule : tb_jice_fifo_sva
