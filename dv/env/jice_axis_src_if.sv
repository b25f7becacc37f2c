// AXI4-Stream port of jice_top driven by the testbench: the inline ingress (core clock domain).
// The testbench drives the payload and tvalid through src_cb; jice_top drives tready. cycle
// counts core clock edges as jice_axi_if does, so that the stream agents share time stamps.
interface jice_axis_src_if #(
  parameter int unsigned DataWidth = 128,
  parameter int unsigned UserWidth = 64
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

  clocking src_cb @(posedge clk);
    default input #1step output #0;
    output tvalid, tdata, tkeep, tlast, tuser;
    input tready, rst_n, cycle;
  endclocking

endinterface : jice_axis_src_if
