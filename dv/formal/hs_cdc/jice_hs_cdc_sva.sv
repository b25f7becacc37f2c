// Concurrent SVA form of the jice_hs_cdc properties of jice_hs_cdc_fv.sv, for Verilator.
//
// Checker placed beside one jice_hs_cdc instance (T = 8 bits): the same reference
// (transfer count per side, last word taken by the source) as the formal wrapper and the same
// properties written with |-> and |=>. Source-side properties are clocked by src_clk_i, the
// destination-side ones by dst_clk_i; the cross-domain ones are checked on the clock of the side
// they constrain, outside the reset of either side. SrcHold_A checks the stimulus.
module jice_hs_cdc_sva (
  // source domain
  input logic       src_clk_i,
  input logic       src_rst_ni,
  input logic       src_valid_i,
  input logic       src_ready_i,
  input logic [7:0] src_data_i,
  // destination domain
  input logic       dst_clk_i,
  input logic       dst_rst_ni,
  input logic       dst_valid_i,
  input logic       dst_ready_i,
  input logic [7:0] dst_data_i
);

  logic       src_take;
  logic       dst_take;
  logic [1:0] src_cnt_q;
  logic [1:0] dst_cnt_q;
  logic [7:0] src_word_q;
  logic [1:0] in_flight;
  logic       both_run;

  assign src_take  = src_valid_i && src_ready_i;
  assign dst_take  = dst_valid_i && dst_ready_i;
  assign in_flight = src_cnt_q - dst_cnt_q;
  assign both_run  = src_rst_ni && dst_rst_ni;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_cnt_q <= '0;
    end else if (src_take) begin
      src_cnt_q <= src_cnt_q + 1'b1;
    end
  end

  // Datapath copy of the last word taken: no reset needed
  always_ff @(posedge src_clk_i) begin
    if (src_rst_ni && src_take) begin
      src_word_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_cnt_q <= '0;
    end else if (dst_take) begin
      dst_cnt_q <= dst_cnt_q + 1'b1;
    end
  end

  // verilog_format: off  (one clause of a property per line)
  SrcHold_A : assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_valid_i && !src_ready_i |=> src_valid_i && $stable(src_data_i))
    else $error("%m: stimulus broke the valid/ready contract");

  OneInFlightSrc_A : assert property (@(posedge src_clk_i) disable iff (!both_run)
    in_flight <= 2'd1)
    else $error("%m: %0d words in flight", in_flight);

  OneInFlightDst_A : assert property (@(posedge dst_clk_i) disable iff (!both_run)
    in_flight <= 2'd1)
    else $error("%m: %0d words in flight", in_flight);

  SrcReadyEmpty_A : assert property (@(posedge src_clk_i) disable iff (!both_run)
    src_ready_i |-> in_flight == '0)
    else $error("%m: source ready with a word in flight");

  DstValidPending_A : assert property (@(posedge dst_clk_i) disable iff (!both_run)
    dst_valid_i |-> in_flight == 2'd1)
    else $error("%m: destination offers a word that is not in flight");

  DstData_A : assert property (@(posedge dst_clk_i) disable iff (!both_run)
    dst_valid_i |-> dst_data_i == src_word_q)
    else $error("%m: destination word %0h, source took %0h", dst_data_i, src_word_q);

  DstStable_A : assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid_i && !dst_ready_i |=> dst_valid_i && $stable(dst_data_i))
    else $error("%m: destination output changed while valid and not taken");
  // verilog_format: on

endmodule : jice_hs_cdc_sva
