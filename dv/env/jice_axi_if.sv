// AXI4 bus between the master of jice_top and the testbench memory (core clock domain).
//
// The data, ID and address widths are the specification's values of the test's configuration
// (jice_tb_cfg_pkg; jice_ref_spec_check compares the ID and address widths with the RTL's). The
// memory (slave) drives through slv_cb, which samples inputs just before the rising edge and
// drives after it. cycle counts core clock edges so that agents agree on time stamps.
interface jice_axi_if (
  input logic clk,
  input logic rst_n
);

  import jice_tb_cfg_pkg::*;

  localparam int unsigned StrbWidth = SpecDataWidth / 8;
  localparam int unsigned IdWidth = SpecIdWidth;
  localparam int unsigned AddrWidth = SpecAddrWidth;

  // write address
  logic [IdWidth-1:0]   awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0]           awlen;
  logic [2:0]           awsize;
  logic [1:0]           awburst;
  logic                 awlock;
  logic [3:0]           awcache;
  logic [2:0]           awprot;
  logic [3:0]           awqos;
  logic                 awvalid;
  logic                 awready;
  // write data
  logic [SpecDataWidth-1:0] wdata;
  logic [StrbWidth-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;
  // write response
  logic [IdWidth-1:0]   bid;
  logic [1:0]           bresp;
  logic                 bvalid;
  logic                 bready;
  // read address
  logic [IdWidth-1:0]   arid;
  logic [AddrWidth-1:0] araddr;
  logic [7:0]           arlen;
  logic [2:0]           arsize;
  logic [1:0]           arburst;
  logic                 arlock;
  logic [3:0]           arcache;
  logic [2:0]           arprot;
  logic [3:0]           arqos;
  logic                 arvalid;
  logic                 arready;
  // read data
  logic [IdWidth-1:0]   rid;
  logic [SpecDataWidth-1:0] rdata;
  logic [1:0]           rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;

  // Core clock edges since time zero
  longint unsigned      cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking slv_cb @(posedge clk);
    default input #1step output #0;
    output awready, wready, bid, bresp, bvalid, arready, rid, rdata, rresp, rlast, rvalid;
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awvalid;
    input wdata, wstrb, wlast, wvalid, bready;
    input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arvalid;
    input rready, rst_n, cycle;
  endclocking

endinterface : jice_axi_if
