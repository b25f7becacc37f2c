// Concurrent SVA form of the jice_fifo properties of jice_fifo_fv.sv, for Verilator.
//
// Checker placed beside one jice_fifo instance (T = 8 bits): the same reference count
// and tracked word as the formal wrapper, the same properties written with |-> and |=>, and
// InHold_A on the stimulus (the valid/ready contract the formal proof assumes). track_i picks the
// word to track when none is tracked. trk_done_o pulses when a tracked word leaves (statistics).
// The properties sit in a module of their own because Verilator 5.052 shares the sampled state
// of $past and |=> between the iterations of a generate loop.
module jice_fifo_sva #(
  parameter int unsigned Depth = 2,
  localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                flush_i,
  input  logic                in_valid_i,
  input  logic                in_ready_i,
  input  logic [7:0]          in_data_i,
  input  logic                out_valid_i,
  input  logic                out_ready_i,
  input  logic [7:0]          out_data_i,
  input  logic [CntWidth-1:0] count_i,
  input  logic                track_i,
  output logic                trk_done_o
);

  logic                push;
  logic                pop;
  logic [CntWidth-1:0] ref_cnt_q;
  logic                trk_q;
  logic [CntWidth-1:0] trk_ahead_q;
  logic [7:0]          trk_data_q;

  assign push       = in_valid_i && in_ready_i && !flush_i;
  assign pop        = out_valid_i && out_ready_i && !flush_i;
  assign trk_done_o = trk_q && pop && (trk_ahead_q == '0);

  // Reference count and tracked word (datapath fields of the tracked word need no reset)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
      trk_q     <= 1'b0;
    end else if (flush_i) begin
      ref_cnt_q <= '0;
      trk_q     <= 1'b0;
    end else begin
      ref_cnt_q <= ref_cnt_q + CntWidth'(push) - CntWidth'(pop);
      if (trk_q) begin
        if (pop && trk_ahead_q == '0) begin
          trk_q <= 1'b0;
        end
      end else if (push && track_i) begin
        trk_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!trk_q && push && track_i) begin
      trk_data_q  <= in_data_i;
      trk_ahead_q <= ref_cnt_q - CntWidth'(pop);
    end else if (trk_q && pop && trk_ahead_q != '0) begin
      trk_ahead_q <= trk_ahead_q - 1'b1;
    end
  end

  // verilog_format: off  (one clause of a property per line)
  InHold_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_i |=> in_valid_i && $stable(in_data_i))
    else $error("%m: stimulus broke the valid/ready contract");

  // The fill level cannot pass Depth by its width when Depth + 1 is a power of two
  if ((2 ** CntWidth) - 1 != Depth) begin : g_count_range
    CountRange_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_cnt_q <= CntWidth'(Depth))
      else $error("%m: fill level beyond Depth");
  end

  CountMatch_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_i == ref_cnt_q)
    else $error("%m: count_o %0d, expected %0d", count_i, ref_cnt_q);

  OutValid_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i == (ref_cnt_q != '0))
    else $error("%m: out_valid_o does not follow the fill level");

  InReady_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_i == (ref_cnt_q != CntWidth'(Depth)))
    else $error("%m: in_ready_o does not follow the fill level");

  TrackedInside_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q |-> trk_ahead_q < ref_cnt_q)
    else $error("%m: tracked word lost");

  TrackedHead_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q && trk_ahead_q == '0 |-> out_valid_i && out_data_i == trk_data_q)
    else $error("%m: tracked word %0h not at the output", trk_data_q);

  OutStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && !out_ready_i && !flush_i |=> out_valid_i && $stable(out_data_i))
    else $error("%m: output changed while valid and not taken");
  // verilog_format: on

endmodule : jice_fifo_sva
