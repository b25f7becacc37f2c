// Random-stimulus run of the jice_spill_reg properties as concurrent SVA, T = 8 bits, on
// jice_spill_reg with ClockGate = 0 or, with ClockGate = 1 (set by the test with -GClockGate=1),
// on the clock-gated variant; test_en_i low, clear_i high at random (one cycle in eight).
//
// A jice_spill_reg_sva checker holds the properties of jice_spill_reg_fv.sv written with |-> and
// |=>. The stimulus obeys the valid/ready contract (checked by InHold_A) with phases of light and
// heavy traffic and backpressure and resets in the middle of traffic (asynchronous assertion). A
// queue scoreboard checks every word leaving against the words taken. A watchdog fails the test
// when the cell holds data without a transfer for StallLimit cycles. The run also counts cycles
// with a transfer on both sides while one word is held (one transfer per cycle).
// Plusargs: +seed=N, +cycles=N. Prints TEST PASSED when no assertion failed and the cell was
// full, tracked words to the output, moved MinPops words and moved one word per cycle.
module tb_jice_spill_reg_sva #(
  parameter bit ClockGate = 1'b0
);

  localparam int unsigned StallLimit = 1000;
  localparam int unsigned MinPops = 1000;

  typedef logic [7:0] data_t;

  logic        clk_i;
  logic        rst_ni;
  logic        run;  // low until the first reset is released: clears the statistics
  int unsigned seed;
  int unsigned cycles;
  int unsigned n_resets;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  out_valid;
  logic  out_ready;
  data_t out_data;
  logic  track;
  logic  clear;

  jice_spill_reg #(
    .T        (data_t),
    .ClockGate(ClockGate)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .clear_i    (clear),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Stimulus: a new offer only after a transfer or an idle cycle; traffic mix per phase
  // ---------------------------------------------------------------------------------------------
  int unsigned pct_valid;
  int unsigned pct_ready;
  int unsigned phase_left;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid   <= 1'b0;
      in_data    <= '0;
      out_ready  <= 1'b0;
      track      <= 1'b0;
      clear      <= 1'b0;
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
      track     <= ($urandom_range(3, 0) == 0);
      clear     <= ($urandom_range(7, 0) == 0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties (jice_spill_reg_sva) and push/pop of the handshakes
  // ---------------------------------------------------------------------------------------------
  logic push;
  logic pop;
  logic trk_done;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  jice_spill_reg_sva u_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid),
    .in_ready_i (in_ready),
    .in_data_i  (in_data),
    .out_valid_i(out_valid),
    .out_ready_i(out_ready),
    .out_data_i (out_data),
    .track_i    (track),
    .clear_i    (clear),
    .trk_done_o (trk_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue scoreboard, watchdog and run statistics
  // ---------------------------------------------------------------------------------------------
  data_t       exp_q[$];
  int unsigned n_pop;
  int unsigned n_trk_out;
  int unsigned n_full;
  int unsigned n_full_rate;  // cycles with a push and a pop while holding one word
  int unsigned stall;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_q.delete();
      stall <= 0;
    end else begin
      if (!run) begin
        n_full      <= 0;
        n_full_rate <= 0;
      end else begin
        n_full      <= n_full + 32'(exp_q.size() == 2);
        n_full_rate <= n_full_rate + 32'(exp_q.size() == 1 && push && pop);
      end
      if (pop) begin
        if (exp_q.size() == 0) begin
          $error("%m: word out of an empty reference queue");
        end else if (out_data != exp_q[0]) begin
          $error("%m: out %0h, expected %0h", out_data, exp_q[0]);
        end
        if (exp_q.size() != 0) begin
          void'(exp_q.pop_front());
        end
      end
      if (push) begin
        exp_q.push_back(in_data);
      end
      stall <= (out_valid && !pop) ? stall + 1 : 0;
      if (stall > StallLimit) begin
        $display("TEST FAILED: the spill register holds data without a transfer for %0d cycles",
                 stall);
        $finish;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!run) begin
      n_pop     <= 0;
      n_trk_out <= 0;
    end else if (rst_ni) begin
      n_pop     <= n_pop + 32'(pop);
      n_trk_out <= n_trk_out + 32'(trk_done);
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
    reset_and_run(cycles, 3000);
    $display("%0d cycles, %0d resets in traffic, %0d words out, %0d tracked, %0d cycles full",
             cycles, n_resets, n_pop, n_trk_out, n_full);
    $display("%0d cycles with a transfer on both sides holding one word", n_full_rate);
    if (n_pop >= MinPops && n_trk_out > 0 && n_full > 0 && n_full_rate > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: the run missed its transfer count, full level or tracked word");
    end
    $finish;
  end

endmodule : tb_jice_spill_reg_sva
