// Reset sequence of the Verilator benches of the SVA properties, included into the bench module
// (Verilator only, never read by the proofs). It drives the bench's rst_ni and run and counts
// n_resets: reset for three cycles with run low, then run for run_cycles cycles with a
// one-cycle reset in traffic at a falling edge with probability 1 / reset_one_in, so that every
// property also sees a reset between two transfers. Returns at the falling edge of the last
// cycle; the bench then checks its run statistics.
task automatic reset_and_run(input int unsigned run_cycles, input int unsigned reset_one_in);
  n_resets = 0;
  run      = 1'b0;
  rst_ni   = 1'b0;
  repeat (3) @(negedge clk_i);
  rst_ni = 1'b1;
  run    = 1'b1;
  for (int unsigned c = 0; c < run_cycles; c++) begin
    @(negedge clk_i);
    if (rst_ni && $urandom_range(reset_one_in - 1, 0) == 0) begin
      rst_ni = 1'b0;
      n_resets++;
    end else if (!rst_ni) begin
      rst_ni = 1'b1;
    end
  end
endtask
