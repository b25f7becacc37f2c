// Gate-level reset test of the synthesized body-controller netlist (make gatesim), for Icarus.
//
// The netlist of make synth UNIT=top CONFIG=bc runs with the platform's standard-cell Verilog
// models and the macro models of dv/tech/asap7 (4-state: contents and read data start X, an
// unknown enable or address corrupts the array). Every flop starts X, as in silicon at power-on.
// Both resets are held low for ResetCycles core cycles with every input known and test_en_i
// low, then released. From the second core edge in reset (the asynchronous resets have acted)
// to CheckCycles core cycles after the release, on every rising edge of its clock: each valid
// and ready of the AXI4, stream and key-load channels, the APB pready_o and pslverr_o and the
// interrupt must be known; each payload (last flags and tuser included) must be known in every
// edge in which its valid is 1. A payload register without reset may stay X behind a low valid
// (AXI4 and AXI4-Stream define no payload then). Latency: none. Handshakes: all inputs idle
// (valid low, ready high), every port connected at its width.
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
  localparam int unsigned EgressStatusWidth = 17;
  localparam int unsigned PolicyWidth = 15;
  localparam int unsigned KeyLoadOpWidth = 3;
  localparam int unsigned KeyLoadStatusWidth = 3;
  localparam int unsigned PnStateWidth = 65;
  localparam int unsigned AxAttrWidth = 25;  // AxLEN, SIZE, BURST, LOCK, CACHE, PROT and QOS

  logic clk = 1'b0;
  logic apb_clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  int unsigned errors = 0;
  int unsigned valid_edges = 0;  // edges with a valid at 1 (payload checked)

  always #(CorePeriodPs / 2.0 / 1000.0) clk = ~clk;
  always #(ApbPeriodPs / 2.0 / 1000.0) apb_clk = ~apb_clk;

  // APB response and interrupt
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  // AXI4 write address
  logic [IdWidth-1:0] awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  // AXI4 write data and response
  logic [DataWidth-1:0] wdata;
  logic [DataBytes-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  // AXI4 read address and data
  logic [IdWidth-1:0] arid;
  logic [AddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic rready;
  // AXI4-Stream ingress ready, egress
  logic s_tready;
  logic m_tvalid;
  logic [DataWidth-1:0] m_tdata;
  logic [DataBytes-1:0] m_tkeep;
  logic m_tlast;
  logic [EgressStatusWidth-1:0] m_tuser;
  // Key-load request ready, response
  logic kl_req_ready;
  logic kl_rsp_valid;
  logic [KeyLoadOpWidth-1:0] kl_rsp_op;
  logic [7:0] kl_rsp_ctx;
  logic [KeyLoadStatusWidth-1:0] kl_rsp_status;
  logic kl_rsp_xpn;
  logic [PnStateWidth-1:0] kl_rsp_tx_next_pn;
  logic [PnStateWidth-1:0] kl_rsp_rx_lowest_pn;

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
    .kl_req_op_i           ({KeyLoadOpWidth{1'b0}}),
    .kl_req_ctx_i          (8'h00),
    .kl_req_key_size_i     (2'b00),
    .kl_req_key_i          (256'h0),
    .kl_req_xpn_i          (1'b0),
    .kl_req_sci_i          (64'h0),
    .kl_req_ssci_i         (32'h0),
    .kl_req_salt_i         (96'h0),
    .kl_req_replay_window_i(32'h0),
    .kl_req_next_pn_i      (64'h0),
    .kl_req_policy_i       ({PolicyWidth{1'b0}}),
    .kl_rsp_valid_o        (kl_rsp_valid),
    .kl_rsp_ready_i        (1'b1),
    .kl_rsp_op_o           (kl_rsp_op),
    .kl_rsp_ctx_o          (kl_rsp_ctx),
    .kl_rsp_status_o       (kl_rsp_status),
    .kl_rsp_xpn_o          (kl_rsp_xpn),
    .kl_rsp_tx_next_pn_o   (kl_rsp_tx_next_pn),
    .kl_rsp_rx_lowest_pn_o (kl_rsp_rx_lowest_pn)
  );

  // A control output must be known on every checked edge
  task automatic check_known(input string name, input logic unknown);
    if (unknown) begin
      errors++;
      if (errors <= 20) $display("ERROR: %0t ps: %s is unknown", $time, name);
    end
  endtask

  // A payload must be known on every checked edge on which its valid is 1 (the valid itself is
  // checked by check_known)
  task automatic check_payload(input string name, input logic valid, input logic unknown);
    if (valid === 1'b1) begin
      valid_edges++;
      check_known(name, unknown);
    end
  endtask

  // Payloads judged with their valid (the stream egress tuser on a last beat only)
  logic [IdWidth+AddrWidth+AxAttrWidth-1:0] aw_payload;
  logic [IdWidth+AddrWidth+AxAttrWidth-1:0] ar_payload;
  logic [KeyLoadOpWidth+8+KeyLoadStatusWidth+1+2*PnStateWidth-1:0] kl_rsp_payload;
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos};
  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos};
  assign kl_rsp_payload = {
    kl_rsp_op, kl_rsp_ctx, kl_rsp_status, kl_rsp_xpn, kl_rsp_tx_next_pn, kl_rsp_rx_lowest_pn
  };

  always @(posedge clk) begin
    if (checking) begin
      check_known("m_axi_awvalid_o", $isunknown(awvalid));
      check_known("m_axi_wvalid_o", $isunknown(wvalid));
      check_known("m_axi_bready_o", $isunknown(bready));
      check_known("m_axi_arvalid_o", $isunknown(arvalid));
      check_known("m_axi_rready_o", $isunknown(rready));
      check_known("s_axis_tready_o", $isunknown(s_tready));
      check_known("m_axis_tvalid_o", $isunknown(m_tvalid));
      check_known("kl_req_ready_o", $isunknown(kl_req_ready));
      check_known("kl_rsp_valid_o", $isunknown(kl_rsp_valid));
      check_payload("m_axi_aw payload", awvalid, $isunknown(aw_payload));
      check_payload("m_axi_wlast_o", wvalid, $isunknown(wlast));
      check_payload("m_axi_wstrb_o", wvalid, $isunknown(wstrb));
      check_payload("m_axi_ar payload", arvalid, $isunknown(ar_payload));
      check_payload("m_axis_tlast_o", m_tvalid, $isunknown(m_tlast));
      check_payload("m_axis_tkeep_o", m_tvalid, $isunknown(m_tkeep));
      check_payload("m_axis_tuser_o", m_tvalid && (m_tlast === 1'b1), $isunknown(m_tuser));
      check_payload("kl_rsp payload", kl_rsp_valid, $isunknown(kl_rsp_payload));
    end
  end

  always @(posedge apb_clk) begin
    if (checking) begin
      check_known("pready_o", $isunknown(pready));
      check_known("pslverr_o", $isunknown(pslverr));
      check_known("irq_o", $isunknown(irq));
    end
  end

  // Write data and stream data are not judged: their bytes are defined by the strobes and keep
  logic unused;
  assign unused = ^{prdata, wdata, m_tdata};

  initial begin
    $display("tb_jice_gate_reset: body-controller netlist, resets low for %0d core cycles",
             ResetCycles);
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (CheckCycles) @(posedge clk);
    $display("tb_jice_gate_reset: %0d core cycles checked after the release, %0d payload checks",
             CheckCycles, valid_edges);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule : tb_jice_gate_reset
