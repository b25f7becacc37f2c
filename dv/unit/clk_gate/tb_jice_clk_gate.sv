// Unit test of the clock gate wrapper jice_clk_gate at the mapping it is built with.
//
// Without defines the wrapper is its latch-and-AND model; with +define+JICE_ASAP7_CELLS it is the
// platform's ICGx1_ASAP7_75t_R (model in dv/tech/asap7), which the test checks was instantiated.
// en_i and test_en_i change at random times away from the clock edges: in the low phase (one or
// several times), and in the high phase, where a change must neither cut nor start a pulse.
// Checked independently of the design: every change of clk_o falls on a clock edge and follows
// it (a rise with the clock's rise, a fall with its fall, so no glitch and no shortened pulse);
// one time unit after each rising edge clk_o equals en_i || test_en_i as they stood at that edge;
// clk_o is low in every low phase; the count of gated pulses matches. Each scenario must occur
// at least MinEvents times. Plusargs: +seed=N.
module tb_jice_clk_gate;

  import jice_asap7_model_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned HalfPeriod = 10;
  localparam int unsigned MinEvents = 100;
  localparam int unsigned MaxMessages = 10;

  logic        clk_i = 1'b0;
  logic        en = 1'b0;
  logic        test_en = 1'b0;
  logic        clk_o;
  time         t_clk_edge = 0;      // time of the last clock edge
  bit          exp_open = 1'b0;     // en || test_en at the last rising edge
  int unsigned errors = 0;
  int unsigned n_open = 0;          // rising edges with the gate open
  int unsigned n_closed = 0;        // rising edges with the gate closed
  int unsigned n_pulses = 0;        // rising edges of clk_o
  int unsigned n_high_change_open = 0;    // enable dropped during a passed pulse
  int unsigned n_high_change_closed = 0;  // enable raised during a blocked pulse
  int unsigned n_low_changes = 0;   // enable changes in a low phase
  int unsigned n_test_open = 0;     // gate open by test_en_i alone
  string       scope_name;

  jice_clk_gate u_dut (
    .clk_i    (clk_i),
    .en_i     (en),
    .test_en_i(test_en),
    .clk_o    (clk_o)
  );

  initial scope_name = $sformatf("%m");

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxMessages) begin
      $display("tb_jice_clk_gate: ERROR at %0t: %s", $time, msg);
    end
  endfunction

  function automatic void require_events(string what, int unsigned n);
    if (n < MinEvents) begin
      fail($sformatf("scenario not covered: %s (%0d times, at least %0d needed)", what, n, MinEvents
           ));
    end
  endfunction

  // Every change of the gated clock sits on a clock edge and follows its direction
  always @(clk_o) begin
    if (($time != t_clk_edge) || (clk_o !== clk_i)) begin
      fail($sformatf(
           "clk_o changed to %b with clk_i %b, last clock edge at %0t", clk_o, clk_i, t_clk_edge));
    end
    if (clk_o === 1'b1) begin
      n_pulses++;
    end
  end

  // Enable stimulus, never on a clock edge
  initial begin
    bit toggle_test;
    forever begin
      #($urandom_range(3 * HalfPeriod, 1));
      if (($time % HalfPeriod) == 0) begin
        #1;
      end
      toggle_test = ($urandom_range(7) == 0);
      if (clk_i === 1'b1) begin
        // The latch is closed: the pulse already decided must stay as it is
        if (exp_open && !toggle_test && en && !test_en) begin
          n_high_change_open++;
        end else if (!exp_open) begin
          n_high_change_closed++;
        end
      end else begin
        n_low_changes++;
      end
      if (toggle_test) begin
        test_en = ~test_en;
      end else begin
        en = ~en;
      end
    end
  end

  initial begin
    int unsigned seed;
    int unsigned exp_cells = 0;
    int unsigned n_cells;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef JICE_ASAP7_CELLS
    exp_cells = 1;
    $display("tb_jice_clk_gate: seed %0d, ICG cell mapping (JICE_ASAP7_CELLS)", seed);
`else
    $display("tb_jice_clk_gate: seed %0d, latch model", seed);
`endif
    for (int unsigned c = 0; c < Cycles; c++) begin
      #HalfPeriod;
      exp_open   = en || test_en;
      t_clk_edge = $time;
      clk_i      = 1'b1;
      if (exp_open) begin
        n_open++;
        if (!en) begin
          n_test_open++;
        end
      end else begin
        n_closed++;
      end
      #1;
      if (clk_o !== exp_open) begin
        fail($sformatf("clk_o %b after a rising edge, expected %b", clk_o, exp_open));
      end
      #(HalfPeriod - 1);
      t_clk_edge = $time;
      clk_i      = 1'b0;
      #1;
      if (clk_o !== 1'b0) begin
        fail("clk_o high in the low phase");
      end
      #(HalfPeriod - 1);
    end
    #HalfPeriod;
    if (n_pulses != n_open) begin
      fail($sformatf("%0d gated pulses, %0d rising edges with the gate open", n_pulses, n_open));
    end
    require_events("pulse passed", n_open);
    require_events("pulse blocked", n_closed);
    require_events("pulse passed by test_en_i alone", n_test_open);
    require_events("enable dropped during a passed pulse", n_high_change_open);
    require_events("enable raised during a blocked pulse", n_high_change_closed);
    require_events("enable change in a low phase", n_low_changes);
    n_cells = count_instances("ICGx1_ASAP7_75t_R", scope_name);
    if ((n_cells != exp_cells) || (count_instances("", scope_name) != exp_cells)) begin
      fail($sformatf("mapping: %0d ICG cell models, expected %0d", n_cells, exp_cells));
    end
    $display("tb_jice_clk_gate: %0d cycles, %0d passed, %0d blocked, %0d by test_en_i,", Cycles,
             n_open, n_closed, n_test_open);
    $display("tb_jice_clk_gate: %0d enable changes in high phases (%0d open, %0d closed), %0d low",
             n_high_change_open + n_high_change_closed, n_high_change_open, n_high_change_closed,
             n_low_changes);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule : tb_jice_clk_gate
