// AXI4-Stream port of jice_top taken by the testbench: the inline egress (core clock domain).
// jice_top drives the payload and tvalid; the testbench drives tready through snk_cb. cycle
// counts core clock edges as jice_axi_if does, so that the stream agents share time stamps.
interface jice_axis_snk_if #(
  parameter int unsigned DataWidth = 128,
  parameter int unsigned UserWidth = 4
) (
  input logic clk,
  input logic rst_n
);

  logic                   tvalid;
  logic                   tready;
  logic [DataWidth-1:0]   tdata;
  logic [DataWidth/8-1:0] tkeep;
  logic                   tlast;
  logic [UserWidth-1:0]   tuser;

  // Core clock edges since time zero
  longint unsigned        cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking snk_cb @(posedge clk);
    default input #1step output #0;
    output tready;
    input tvalid, tdata, tkeep, tlast, tuser, rst_n, cycle;
  endclocking

endinterface : jice_axis_snk_if
