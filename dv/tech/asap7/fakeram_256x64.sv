// Simulation model of the ASAP7 macro fakeram_256x64: 256 words of 64 bits, one port, no
// write mask. Pins as in the platform's Liberty and LEF views; behaviour in
// jice_asap7_sram_model.
module fakeram_256x64 (
  input  logic           clk,
  input  logic           ce_in,       // chip enable
  input  logic           we_in,       // write (high) or read
  input  logic [7:0]     addr_in,
  input  logic [63:0]    wd_in,
  output logic [63:0]    rd_out
);

  import jice_asap7_model_pkg::note_instance;

  jice_asap7_sram_model #(
    .Depth(256),
    .Width(64)
  ) u_model (
    .clk_i  (clk),
    .ce_i   (ce_in),
    .we_i   (we_in),
    .addr_i (addr_in),
    .wdata_i(wd_in),
    .rdata_o(rd_out)
  );

  initial note_instance("fakeram_256x64", $sformatf("%m"));

endmodule : fakeram_256x64
