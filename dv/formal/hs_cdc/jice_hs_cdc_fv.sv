// Formal wrapper of jice_hs_cdc (T = logic [7:0]) for SymbiYosys with multiclock on.
//
// Both clocks are free inputs: the solver picks every edge of each, so any frequency ratio and
// phase is covered, simultaneous edges included. The synchronizers are modelled as the two flops
// they are (no metastability model). Resets as jice_top makes them: the free input rst_ni asserts
// both domain resets at once (asynchronously, at any time and as often as the solver likes, and
// in the first step); each domain leaves reset on an edge of its own clock chosen by a free input,
// so the two sides leave reset in any order. A reset of one side alone is not covered. The source
// holds src_valid_i and src_data_i from a refused offer to the transfer (valid/ready contract);
// dst_ready_i is free. The reference counts source transfers and destination transfers (two bits
// each) and keeps the last word taken by the source. Assertions: at most one word is in flight
// (source count minus destination count is 0 or 1, so no word is lost, overwritten or
// duplicated); the source is ready only with no word in flight; the destination offers a word
// only while one is in flight, and it is the last word the source took; the destination output
// holds while valid and not taken. Clocked assertions use $past on their own clock, once that
// clock has had an edge out of reset; the cross-domain ones are immediate assertions checked on
// every solver step. jice_hs_cdc_sva.sv holds the same properties as concurrent SVA.
module jice_hs_cdc_fv (
  // reset of both domains (asserted together) and the release edge of each
  input logic       rst_ni,
  input logic       src_release_i,
  input logic       dst_release_i,
  // source domain
  input logic       src_clk_i,
  input logic       src_valid_i,
  input logic [7:0] src_data_i,
  // destination domain
  input logic       dst_clk_i,
  input logic       dst_ready_i
);

  typedef logic [7:0] data_t;

  logic  src_rst_n;
  logic  dst_rst_n;
  logic  src_ready;
  logic  dst_valid;
  data_t dst_data;

  jice_hs_cdc #(
    .T(data_t)
  ) u_dut (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_n),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready),
    .src_data_i (src_data_i),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_n),
    .dst_valid_o(dst_valid),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------------
  // Domain resets: asynchronous assertion by rst_ni, release on a chosen edge of the own clock
  always_ff @(posedge src_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_rst_n <= 1'b0;
    end else if (src_release_i) begin
      src_rst_n <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_rst_n <= 1'b0;
    end else if (dst_release_i) begin
      dst_rst_n <= 1'b1;
    end
  end

  // The initializer marks the state before the first edge of the source clock (formal only)
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge src_clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic src_wait;  // source offer refused outside reset: the producer must hold it

  assign src_wait = src_rst_n && src_valid_i && !src_ready;

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
  end

  SrcHold_M : assume property (@(posedge src_clk_i)
    !(src_rst_n && $past(src_wait)) || (src_valid_i && src_data_i == $past(src_data_i)));
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reference: transfer counts per side and the last word taken
  // ---------------------------------------------------------------------------------------------
  logic       src_take;
  logic       dst_take;
  logic [1:0] src_cnt_q;
  logic [1:0] dst_cnt_q;
  data_t      src_word_q;
  logic [1:0] in_flight;
  logic       dst_past_q;  // an edge of dst_clk_i out of reset came before: $past is defined

  assign src_take  = src_valid_i && src_ready;
  assign dst_take  = dst_valid && dst_ready_i;
  assign in_flight = src_cnt_q - dst_cnt_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_cnt_q  <= '0;
      src_word_q <= '0;
    end else if (src_take) begin
      src_cnt_q  <= src_cnt_q + 1'b1;
      src_word_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_cnt_q  <= '0;
      dst_past_q <= 1'b0;
    end else begin
      dst_past_q <= 1'b1;
      if (dst_take) begin
        dst_cnt_q <= dst_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  logic dst_wait;  // destination output not taken: the cell must hold it

  assign dst_wait = dst_valid && !dst_ready_i;

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (src_rst_n && dst_rst_n) begin
      OneInFlight_A : assert (in_flight <= 2'd1);
      SrcReadyEmpty_A : assert (!src_ready || in_flight == 2'd0);
      DstValidPending_A : assert (!dst_valid || in_flight == 2'd1);
      DstData_A : assert (!dst_valid || dst_data == src_word_q);
    end
  end

  DstStable_A : assert property (@(posedge dst_clk_i) disable iff (!dst_rst_n)
    !(dst_past_q && $past(dst_wait)) || (dst_valid && dst_data == $past(dst_data)));
  // verilog_format: on

  // ---------------------------------------------------------------------------------------------
  // Reachability (cover run): two words crossed with the source ready again, and a word crossed
  // after a reset in traffic
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic crossed_q = 1'b0;  // a word crossed (formal only)
  logic reset_seen_q = 1'b0;  // rst_ni came after a word crossed (formal only)

  always_ff @(posedge dst_clk_i) begin
    if (dst_rst_n && dst_take) begin
      crossed_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (crossed_q && !rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (src_rst_n && dst_rst_n) begin
      TwoWords_C : cover (dst_cnt_q == 2'd2 && src_ready);
      AfterReset_C : cover (reset_seen_q && dst_cnt_q == 2'd1);
    end
  end
  // verilog_format: on

endmodule : jice_hs_cdc_fv
