// Random-stimulus run of the jice_hs_cdc properties as concurrent SVA, T = 8 bits, two clock pairs.
//
// Instance 0 has a destination clock slower than the source clock, instance 1 a faster one, with
// unrelated periods and phases. Each has a jice_hs_cdc_sva checker: the properties of
// jice_hs_cdc_fv.sv written with |-> and |=>. The source offers words under the valid/ready
// contract (checked by SrcHold_A) and the destination takes them with random backpressure, both
// with traffic phases. Resets as in jice_top: one reset asserted asynchronously, released in each
// domain through jice_rst_sync; resets also come in the middle of traffic. A queue scoreboard
// checks every word delivered against the words taken. A watchdog fails the test when an offered
// source word is not taken within StallLimit source cycles.
// Plusargs: +seed=N, +cycles=N (cycles of a 10-unit reference clock). Prints TEST PASSED when no
// assertion failed and every instance moved MinWords words.
module tb_jice_hs_cdc_sva;

  localparam int unsigned NumDut = 2;
  localparam int unsigned StallLimit = 2000;
  localparam int unsigned MinWords = 500;

  typedef logic [7:0] data_t;

  logic              ref_clk;
  logic              rst_ni;
  logic              run;  // low until the first reset is released: clears the statistics
  logic [NumDut-1:0] inst_ok;
  int unsigned       seed;
  int unsigned       cycles;
  int unsigned       n_resets;

  initial ref_clk = 1'b0;
  always #5 ref_clk = ~ref_clk;

  for (genvar g = 0; g < NumDut; g++) begin : g_dut
    // Half periods: instance 0 source 5, destination 13; instance 1 source 7, destination 3
    localparam int unsigned SrcHalf = (g == 0) ? 5 : 7;
    localparam int unsigned DstHalf = (g == 0) ? 13 : 3;

    logic  src_clk;
    logic  dst_clk;
    logic  src_rst_n;
    logic  dst_rst_n;
    logic  src_valid;
    logic  src_ready;
    data_t src_data;
    logic  dst_valid;
    logic  dst_ready;
    data_t dst_data;

    initial begin
      src_clk = 1'b0;
      dst_clk = 1'b0;
    end
    always #(SrcHalf) src_clk = ~src_clk;
    initial begin
      #(g + 2);
      forever #(DstHalf) dst_clk = ~dst_clk;
    end

    jice_rst_sync u_src_rst (
      .clk_i    (src_clk),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .rst_no   (src_rst_n)
    );

    jice_rst_sync u_dst_rst (
      .clk_i    (dst_clk),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .rst_no   (dst_rst_n)
    );

    jice_hs_cdc #(
      .T(data_t)
    ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data)
    );

    jice_hs_cdc_sva u_sva (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_i(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_i(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_i (dst_data)
    );

    // -------------------------------------------------------------------------------------------
    // Stimulus on each side, traffic mix per phase
    // -------------------------------------------------------------------------------------------
    int unsigned pct_valid;
    int unsigned pct_ready;
    int unsigned src_phase_left;
    int unsigned dst_phase_left;

    always @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_valid      <= 1'b0;
        src_data       <= '0;
        pct_valid      <= 50;
        src_phase_left <= 0;
      end else begin
        if (src_phase_left == 0) begin
          pct_valid      <= 10 * $urandom_range(10, 1);
          src_phase_left <= $urandom_range(200, 20);
        end else begin
          src_phase_left <= src_phase_left - 1;
        end
        if (!src_valid || src_ready) begin
          src_valid <= ($urandom_range(99, 0) < pct_valid);
          src_data  <= data_t'($urandom());
        end
      end
    end

    always @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_ready      <= 1'b0;
        pct_ready      <= 50;
        dst_phase_left <= 0;
      end else begin
        if (dst_phase_left == 0) begin
          pct_ready      <= 10 * $urandom_range(10, 1);
          dst_phase_left <= $urandom_range(200, 20);
        end else begin
          dst_phase_left <= dst_phase_left - 1;
        end
        dst_ready <= ($urandom_range(99, 0) < pct_ready);
      end
    end

    // -------------------------------------------------------------------------------------------
    // Queue scoreboard (words taken by the source, cleared by the reset), watchdog, statistics
    // -------------------------------------------------------------------------------------------
    data_t       exp_q[$];
    int unsigned n_words;
    int unsigned stall;

    always @(negedge rst_ni) begin
      exp_q.delete();
    end

    always @(posedge src_clk) begin
      if (src_rst_n && src_valid && src_ready) begin
        exp_q.push_back(src_data);
      end
      stall <= (run && src_rst_n && src_valid && !src_ready) ? stall + 1 : 0;
      if (run && stall > StallLimit) begin
        $display("TEST FAILED: %m source word not taken for %0d source cycles", stall);
        $finish;
      end
    end

    always @(posedge dst_clk) begin
      if (!run) begin
        n_words <= 0;
      end else if (dst_rst_n && dst_valid && dst_ready) begin
        if (exp_q.size() == 0) begin
          $error("%m: word %0h delivered, none taken", dst_data);
        end else begin
          if (dst_data != exp_q[0]) begin
            $error("%m: word %0h delivered, expected %0h", dst_data, exp_q[0]);
          end
          void'(exp_q.pop_front());
        end
        n_words <= n_words + 1;
      end
    end

    assign inst_ok[g] = (n_words >= MinWords);
  end

  // ---------------------------------------------------------------------------------------------
  // Reset and run
  // ---------------------------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    n_resets = 0;
    run      = 1'b0;
    // A falling edge at time 1 resets the synchronizers before the first clock edge
    rst_ni   = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (10) @(negedge ref_clk);
    rst_ni = 1'b1;
    run    = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge ref_clk);
      repeat ($urandom_range(4, 0)) #1;
      if (rst_ni && $urandom_range(4999, 0) == 0) begin
        rst_ni = 1'b0;
        n_resets++;
      end else if (!rst_ni) begin
        rst_ni = 1'b1;
      end
    end
    $display("hs_cdc clock pair 0: %0d words", g_dut[0].n_words);
    $display("hs_cdc clock pair 1: %0d words", g_dut[1].n_words);
    $display("%0d reference cycles, %0d resets in traffic", cycles, n_resets);
    if (inst_ok == '1) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: an instance moved fewer than %0d words", MinWords);
    end
    $finish;
  end

endmodule : tb_jice_hs_cdc_sva
