// Concurrent SVA form of the jice_spill_reg properties of jice_spill_reg_fv.sv, for Verilator.
//
// Checker placed beside one jice_spill_reg instance of either variant (T = 8 bits): the
// same reference count and tracked word as the formal wrapper, the same properties written with
// |-> and |=>, and InHold_A on the stimulus (the valid/ready contract the formal proof assumes).
// track_i picks the word to track when none is tracked. trk_done_o pulses when a tracked word
// leaves (statistics). ClearOut_A: a clear leaves zero on an empty output.
module jice_spill_reg_sva (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                in_valid_i,
  input  logic                in_ready_i,
  input  logic [7:0]          in_data_i,
  input  logic                out_valid_i,
  input  logic                out_ready_i,
  input  logic [7:0]          out_data_i,
  input  logic                track_i,
  input  logic                clear_i,
  output logic                trk_done_o
);

  localparam int unsigned Entries = 2;
  localparam int unsigned CntWidth = 2;

  logic                push;
  logic                pop;
  logic [CntWidth-1:0] ref_cnt_q;
  logic                trk_q;
  logic [CntWidth-1:0] trk_ahead_q;
  logic [7:0]          trk_data_q;

  assign push       = in_valid_i && in_ready_i;
  assign pop        = out_valid_i && out_ready_i;
  assign trk_done_o = trk_q && pop && (trk_ahead_q == '0);

  // Reference count and tracked word (datapath fields of the tracked word need no reset)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  CountRange_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_cnt_q <= CntWidth'(Entries))
    else $error("%m: fill level beyond two entries");

  OutValid_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i == (ref_cnt_q != '0))
    else $error("%m: out_valid_o does not follow the fill level");

  InReady_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_i == (ref_cnt_q != CntWidth'(Entries)))
    else $error("%m: in_ready_o does not follow the fill level");

  TrackedInside_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q |-> trk_ahead_q < ref_cnt_q)
    else $error("%m: tracked word lost");

  TrackedHead_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_q && trk_ahead_q == '0 |-> out_valid_i && out_data_i == trk_data_q)
    else $error("%m: tracked word %0h not at the output", trk_data_q);

  OutStable_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_i && !out_ready_i |=> out_valid_i && $stable(out_data_i))
    else $error("%m: output changed while valid and not taken");

  ClearOut_A : assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> out_valid_i || (out_data_i == '0))
    else $error("%m: a clear left %0h on the empty output", out_data_i);
  // verilog_format: on

endmodule : jice_spill_reg_sva
