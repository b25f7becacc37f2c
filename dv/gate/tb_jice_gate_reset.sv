// Gate-level reset test of the synthesized body-controller netlist (make gatesim), for Icarus.
//
// The netlist of make synth UNIT=top CONFIG=bc runs with the platform's standard-cell Verilog
// models and the macro models of dv/tech/asap7 (4-state: contents and read data start X, an
// unknown enable or address corrupts the array). Every flop starts X, as in silicon at power-on.
// Both resets are held low for ResetCycles core cycles with every input known and test_en_i
// low, then released. From the second core edge in reset (the asynchronous resets have acted)
// to CheckCycles core cycles after the release, every control output (the valid, ready and last
// of each AXI4, stream and key-load channel, the APB response and the interrupt) must be known
// on every rising edge of its clock. Data outputs may stay X behind a
// low valid. Latency: none. Handshakes: all inputs idle (valid low, ready high).
`timescale 1ns / 1ps
module tb_jice_gate_reset;

  localparam int unsigned CorePeriodPs = 2000;
  localparam int unsigned ApbPeriodPs = 10000;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned CheckCycles = 200;

  // Port widths of the body-controller netlist: 64-bit data; the widths of jice_pkg (AXI4 IDs
  // and addresses, the sideband word, the egress status and the usage policy), typed in as
  // Icarus does not read the RTL packages. dv/bin/run_gatesim fails on a port-width warning, so
  // a changed width shows there.
  localparam int unsigned DataWidth = 64;
  localparam int unsigned DataBytes = DataWidth / 8;
  localparam int unsigned IdWidth = 4;
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned SidebandWidth = 70;
  localparam int unsigned EgressStatusWidth = 8;
  localparam int unsigned PolicyWidth = 13;

  logic clk = 1'b0;
  logic apb_clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  int unsigned errors = 0;

  always #(CorePeriodPs / 2.0 / 1000.0) clk = ~clk;
  always #(ApbPeriodPs / 2.0 / 1000.0) apb_clk = ~apb_clk;

  // Control outputs
  logic [31:0] prdata;
  logic pready, pslverr, irq;
  logic awvalid, wvalid, wlast, bready, arvalid, rready;
  logic s_tready, m_tvalid, m_tlast;
  logic kl_req_ready, kl_rsp_valid;
  // Data outputs (not checked)
  logic [IdWidth-1:0] awid, arid;
  logic [AddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst;
  logic awlock, arlock;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic [DataWidth-1:0] wdata, m_tdata;
  logic [DataBytes-1:0] wstrb, m_tkeep;
  logic [EgressStatusWidth-1:0] m_tuser;
  logic [1:0] kl_rsp_op, kl_rsp_status;
  logic [7:0] kl_rsp_ctx;

  jice_top u_dut (
    // Clocks, resets, scan
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .apb_clk_i             (apb_clk),
    .apb_rst_ni            (rst_n),
    .test_en_i             (1'b0),
    // APB4, idle
    .psel_i                (1'b0),
    .penable_i             (1'b0),
    .pwrite_i              (1'b0),
    .paddr_i               (12'h0),
    .pwdata_i              (32'h0),
    .pstrb_i               (4'h0),
    .pprot_i               (3'h0),
    .prdata_o              (prdata),
    .pready_o              (pready),
    .pslverr_o             (pslverr),
    .irq_o                 (irq),
    // AXI4 write channels, slave ready
    .m_axi_awid_o          (awid),
    .m_axi_awaddr_o        (awaddr),
    .m_axi_awlen_o         (awlen),
    .m_axi_awsize_o        (awsize),
    .m_axi_awburst_o       (awburst),
    .m_axi_awlock_o        (awlock),
    .m_axi_awcache_o       (awcache),
    .m_axi_awprot_o        (awprot),
    .m_axi_awqos_o         (awqos),
    .m_axi_awvalid_o       (awvalid),
    .m_axi_awready_i       (1'b1),
    .m_axi_wdata_o         (wdata),
    .m_axi_wstrb_o         (wstrb),
    .m_axi_wlast_o         (wlast),
    .m_axi_wvalid_o        (wvalid),
    .m_axi_wready_i        (1'b1),
    .m_axi_bid_i           ({IdWidth{1'b0}}),
    .m_axi_bresp_i         (2'b00),
    .m_axi_bvalid_i        (1'b0),
    .m_axi_bready_o        (bready),
    // AXI4 read channels, slave ready, no data
    .m_axi_arid_o          (arid),
    .m_axi_araddr_o        (araddr),
    .m_axi_arlen_o         (arlen),
    .m_axi_arsize_o        (arsize),
    .m_axi_arburst_o       (arburst),
    .m_axi_arlock_o        (arlock),
    .m_axi_arcache_o       (arcache),
    .m_axi_arprot_o        (arprot),
    .m_axi_arqos_o         (arqos),
    .m_axi_arvalid_o       (arvalid),
    .m_axi_arready_i       (1'b1),
    .m_axi_rid_i           ({IdWidth{1'b0}}),
    .m_axi_rdata_i         ({DataWidth{1'b0}}),
    .m_axi_rresp_i         (2'b00),
    .m_axi_rlast_i         (1'b0),
    .m_axi_rvalid_i        (1'b0),
    .m_axi_rready_o        (rready),
    // AXI4-Stream ingress idle, egress ready
    .s_axis_tvalid_i       (1'b0),
    .s_axis_tready_o       (s_tready),
    .s_axis_tdata_i        ({DataWidth{1'b0}}),
    .s_axis_tkeep_i        ({DataBytes{1'b0}}),
    .s_axis_tlast_i        (1'b0),
    .s_axis_tuser_i        ({SidebandWidth{1'b0}}),
    .m_axis_tvalid_o       (m_tvalid),
    .m_axis_tready_i       (1'b1),
    .m_axis_tdata_o        (m_tdata),
    .m_axis_tkeep_o        (m_tkeep),
    .m_axis_tlast_o        (m_tlast),
    .m_axis_tuser_o        (m_tuser),
    // Key-load port idle, response ready
    .kl_req_valid_i        (1'b0),
    .kl_req_ready_o        (kl_req_ready),
    .kl_req_op_i           (2'b00),
    .kl_req_ctx_i          (8'h00),
    .kl_req_key_size_i     (2'b00),
    .kl_req_key_i          (256'h0),
    .kl_req_sci_i          (64'h0),
    .kl_req_replay_window_i(32'h0),
    .kl_req_next_pn_i      (32'h0),
    .kl_req_policy_i       ({PolicyWidth{1'b0}}),
    .kl_rsp_valid_o        (kl_rsp_valid),
    .kl_rsp_ready_i        (1'b1),
    .kl_rsp_op_o           (kl_rsp_op),
    .kl_rsp_ctx_o          (kl_rsp_ctx),
    .kl_rsp_status_o       (kl_rsp_status)
  );

  task automatic check_known(input string name, input logic value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("ERROR: %0t ps: %s is %b", $time, name, value);
    end
  endtask

  always @(posedge clk) begin
    if (checking) begin
      check_known("m_axi_awvalid_o", awvalid);
      check_known("m_axi_wvalid_o", wvalid);
      check_known("m_axi_wlast_o", wlast);
      check_known("m_axi_bready_o", bready);
      check_known("m_axi_arvalid_o", arvalid);
      check_known("m_axi_rready_o", rready);
      check_known("s_axis_tready_o", s_tready);
      check_known("m_axis_tvalid_o", m_tvalid);
      check_known("m_axis_tlast_o", m_tlast);
      check_known("kl_req_ready_o", kl_req_ready);
      check_known("kl_rsp_valid_o", kl_rsp_valid);
    end
  end

  always @(posedge apb_clk) begin
    if (checking) begin
      check_known("pready_o", pready);
      check_known("pslverr_o", pslverr);
      check_known("irq_o", irq);
    end
  end

  initial begin
    $display("tb_jice_gate_reset: body-controller netlist, resets low for %0d core cycles",
             ResetCycles);
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (CheckCycles) @(posedge clk);
    $display("tb_jice_gate_reset: %0d core cycles checked after the release", CheckCycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule : tb_jice_gate_reset
