// Formal wrapper of jice_fifo (T = logic [7:0], test_en_i low) for SymbiYosys through the
// read_slang frontend, either variant: with ClockGate = 1 the proof runs with the clock free
// (multiclock), as the entries are clocked by the latch-and-AND clock gates.
//
// Every input is free. Assumptions: reset in the first cycle; the producer holds in_valid_i and
// in_data_i from a refused offer to the transfer (valid/ready contract). flush_i, out_ready_i and
// later resets are unconstrained. A reference count follows pushes minus pops (flush clears it);
// a tracked word, chosen by the free input track_i on any push, records its data and the number
// of entries ahead of it, decremented on every pop. Assertions, one expression each (a register
// of the last cycle instead of |=>): the fill level, out_valid_o and in_ready_o follow the
// reference count within 0..Depth (in_ready_o depends on the fill level only, so Depth >= 2
// sustains one transfer per cycle); the tracked word stays inside and leaves after exactly the
// entries ahead of it, with its data (no loss, duplication or reordering); the output holds while
// valid and not taken. jice_fifo_sva.sv holds the same properties as concurrent SVA for Verilator.
module jice_fifo_fv #(
  parameter int unsigned Depth = 2,
  parameter bit          ClockGate = 1'b0,  // the variant of jice_fifo under proof
  localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       flush_i,
  // write side
  input logic       in_valid_i,
  input logic [7:0] in_data_i,
  // read side
  input logic       out_ready_i,
  // picks the word to track (free)
  input logic       track_i
);

  typedef logic [7:0] data_t;

  logic                in_ready;
  logic                out_valid;
  data_t               out_data;
  logic [CntWidth-1:0] count;

  jice_fifo #(
    .T        (data_t),
    .Depth    (Depth),
    .ClockGate(ClockGate)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------------
  logic in_wait;  // offer refused outside reset: the producer must hold it
  logic out_wait;  // output not taken outside reset and flush: the cell must hold it

  assign in_wait  = rst_ni && in_valid_i && !in_ready;
  assign out_wait = rst_ni && out_valid && !out_ready_i && !flush_i;

  // The last cycle's waits and payloads, in registers that the reset clears (rather than
  // $past): with the clock free (multiclock, gated cell) a reset pulse may fall between two
  // edges, and a wait before it must not bind the cycle after it
  logic  in_wait_q;
  logic  out_wait_q;
  data_t in_data_q;
  data_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q  <= 1'b0;
      out_wait_q <= 1'b0;
      in_data_q  <= '0;
      out_data_q <= '0;
    end else begin
      in_wait_q  <= in_wait;
      out_wait_q <= out_wait;
      in_data_q  <= in_data_i;
      out_data_q <= out_data;
    end
  end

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

  InHold_M : assume property (@(posedge clk_i)
    !(rst_ni && in_wait_q) || (in_valid_i && in_data_i == in_data_q));
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reference count and tracked word
  // ---------------------------------------------------------------------------------------------
  logic                push;
  logic                pop;
  logic [CntWidth-1:0] ref_cnt_d;
  logic [CntWidth-1:0] ref_cnt_q;
  logic                trk_d;
  logic                trk_q;
  logic [CntWidth-1:0] trk_ahead_d;
  logic [CntWidth-1:0] trk_ahead_q;
  data_t               trk_data_d;
  data_t               trk_data_q;

  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i && !flush_i;

  always_comb begin
    ref_cnt_d = ref_cnt_q;
    if (flush_i) begin
      ref_cnt_d = '0;
    end else if (push && !pop) begin
      ref_cnt_d = ref_cnt_q + 1'b1;
    end else if (pop && !push) begin
      ref_cnt_d = ref_cnt_q - 1'b1;
    end
  end

  always_comb begin
    trk_d       = trk_q;
    trk_ahead_d = trk_ahead_q;
    trk_data_d  = trk_data_q;
    if (flush_i) begin
      trk_d = 1'b0;
    end else if (trk_q) begin
      if (pop && trk_ahead_q == '0) begin
        trk_d = 1'b0;
      end else if (pop) begin
        trk_ahead_d = trk_ahead_q - 1'b1;
      end
    end else if (push && track_i) begin
      trk_d       = 1'b1;
      trk_data_d  = in_data_i;
      trk_ahead_d = ref_cnt_q - CntWidth'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q   <= '0;
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
      trk_data_q  <= '0;
    end else begin
      ref_cnt_q   <= ref_cnt_d;
      trk_q       <= trk_d;
      trk_ahead_q <= trk_ahead_d;
      trk_data_q  <= trk_data_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  // verilog_format: off  (one clause of a property per line)
  // The fill level cannot pass Depth by its width when Depth + 1 is a power of two
  if ((2 ** CntWidth) - 1 != Depth) begin : g_count_range
    CountRange_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_cnt_q <= CntWidth'(Depth));
  end

  CountMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count == ref_cnt_q);

  OutValid_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid == (ref_cnt_q != '0));

  InReady_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready == (ref_cnt_q != CntWidth'(Depth)));

  TrackedInside_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !trk_q || (trk_ahead_q < ref_cnt_q));

  TrackedHead_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trk_q && trk_ahead_q == '0) || (out_valid && out_data == trk_data_q));

  OutStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_wait_q || (out_valid && out_data == out_data_q));

  // Reachability (cover runs): full, a tracked word behind Depth - 1 entries, one leaving
  Full_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    count == CntWidth'(Depth));

  TrackedLast_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q && trk_ahead_q == CntWidth'(Depth - 1));

  TrackedLeaves_C : cover property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q && pop && trk_ahead_q == '0);
  // verilog_format: on

endmodule : jice_fifo_fv
