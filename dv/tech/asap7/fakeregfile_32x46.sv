// Simulation model of the ASAP7 macro fakeregfile_32x46: 32 words of 46 bits, one write and
// one read port with their own clocks, bit write mask. Pins as in the platform's Liberty and
// LEF views; behaviour in jice_asap7_regfile_model.
module fakeregfile_32x46 (
  input  logic           wclk,        // write clock
  input  logic           wen_in,
  input  logic [4:0]     waddr_in,
  input  logic [45:0]    wdata_in,
  input  logic [45:0]    wmask_in,    // bits written (high)
  input  logic           rclk,        // read clock
  input  logic           ren_in,
  input  logic [4:0]     raddr_in,
  output logic [45:0]    rdata_out
);

  import jice_asap7_model_pkg::note_instance;

  jice_asap7_regfile_model #(
    .Depth(32),
    .Width(46)
  ) u_model (
    .wclk_i (wclk),
    .wen_i  (wen_in),
    .waddr_i(waddr_in),
    .wdata_i(wdata_in),
    .wmask_i(wmask_in),
    .rclk_i (rclk),
    .ren_i  (ren_in),
    .raddr_i(raddr_in),
    .rdata_o(rdata_out)
  );

  initial note_instance("fakeregfile_32x46", $sformatf("%m"));

endmodule : fakeregfile_32x46
