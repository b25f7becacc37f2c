// Unit test of the RAM wrappers jice_ram_1p and jice_ram_2p at the mapping they are built with.
//
// Without defines every instance is a flop array; with +define+JICE_ASAP7_MACROS and the ASAP7
// models (dv/tech/asap7) the instances over 4,096 bits are macro grids. The sizes pick every
// macro kind of both wrappers, grids of several rows and columns, partly used rows and columns,
// the shipped context and reorder-buffer shapes, the smallest array over the limit and arrays of
// exactly 4,096 bits (flops at every mapping). Each instance runs the same kind of random read,
// write and hold sequence (jice_tb_ram_1p_check, jice_tb_ram_2p_check) against a model array and
// checks the macro grid below it; the expected macro and count per size are typed in here from
// the selection rule of the mapping (fewest bits, then fewest macros). One instance has
// ReadAllRows set: with the macros, every macro of its two-row grid must show the word of the
// last read in the cycle after it. With JICE_ASAP7_CELLS each instance also checks its clock
// gates (ICG cell models) against the count of the common cells specification; one instance has
// rows of 1 bit, which keep write enables. Plusargs: +seed=N.
module tb_jice_ram;

  localparam int unsigned Ops = 20000;
  localparam int unsigned NumOnePort = 13;
  localparam int unsigned NumTwoPort = 8;
  localparam longint unsigned MaxCycles = 64'(Ops) + 4096;

  logic                  clk_i;
  logic [NumOnePort-1:0] done_1p;
  logic [NumTwoPort-1:0] done_2p;
  int unsigned           errors_1p [NumOnePort];
  int unsigned           errors_2p [NumTwoPort];

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  jice_tb_ram_1p_check #(
    .Depth    (512),
    .Width    (512),
    .ExpCell  ("fakeram7_256x256"),
    .ExpMacros(4),
    .Ops      (Ops)
  ) u_1p_256x256_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[0]),
    .errors_o(errors_1p[0])
  );

  jice_tb_ram_1p_check #(
    .Depth    (256),
    .Width    (1024),
    .ExpCell  ("fakeram7_256x256"),
    .ExpMacros(4),
    .Ops      (Ops)
  ) u_1p_ctx_zgw (
    .clk_i   (clk_i),
    .done_o  (done_1p[1]),
    .errors_o(errors_1p[1])
  );

  jice_tb_ram_1p_check #(
    .Depth    (192),
    .Width    (512),
    .ExpCell  ("fakeram7_64x256"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_1p_64x256_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[2]),
    .errors_o(errors_1p[2])
  );

  jice_tb_ram_1p_check #(
    .Depth    (16),
    .Width    (768),
    .ExpCell  ("fakeram7_64x256"),
    .ExpMacros(3),
    .Ops      (Ops)
  ) u_1p_ctx_bc (
    .clk_i   (clk_i),
    .done_o  (done_1p[3]),
    .errors_o(errors_1p[3])
  );

  jice_tb_ram_1p_check #(
    .Depth    (384),
    .Width    (192),
    .ExpCell  ("fakeram7_128x64"),
    .ExpMacros(9),
    .Ops      (Ops)
  ) u_1p_128x64_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[4]),
    .errors_o(errors_1p[4])
  );

  jice_tb_ram_1p_check #(
    .Depth    (300),
    .Width    (300),
    .ExpCell  ("fakeram7_128x64"),
    .ExpMacros(15),
    .Ops      (Ops)
  ) u_1p_128x64_partial (
    .clk_i   (clk_i),
    .done_o  (done_1p[5]),
    .errors_o(errors_1p[5])
  );

  jice_tb_ram_1p_check #(
    .Depth    (65),
    .Width    (64),
    .ExpCell  ("fakeram7_128x64"),
    .ExpMacros(1),
    .Ops      (Ops)
  ) u_1p_128x64_over (
    .clk_i   (clk_i),
    .done_o  (done_1p[6]),
    .errors_o(errors_1p[6])
  );

  jice_tb_ram_1p_check #(
    .Depth    (512),
    .Width    (384),
    .ExpCell  ("fakeram_256x128"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_1p_256x128_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[7]),
    .errors_o(errors_1p[7])
  );

  jice_tb_ram_1p_check #(
    .Depth    (200),
    .Width    (100),
    .ExpCell  ("fakeram_256x128"),
    .ExpMacros(1),
    .Ops      (Ops)
  ) u_1p_256x128_partial (
    .clk_i   (clk_i),
    .done_o  (done_1p[8]),
    .errors_o(errors_1p[8])
  );

  jice_tb_ram_1p_check #(
    .Depth    (512),
    .Width    (192),
    .ExpCell  ("fakeram_256x64"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_1p_256x64_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[9]),
    .errors_o(errors_1p[9])
  );

  jice_tb_ram_1p_check #(
    .Depth    (512),
    .Width    (96),
    .ExpCell  ("fakeram7_256x32"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_1p_256x32_grid (
    .clk_i   (clk_i),
    .done_o  (done_1p[10]),
    .errors_o(errors_1p[10])
  );

  jice_tb_ram_1p_check #(
    .Depth    (64),
    .Width    (64),
    .ExpCell  (""),
    .ExpMacros(0),
    .Ops      (Ops)
  ) u_1p_flops (
    .clk_i   (clk_i),
    .done_o  (done_1p[11]),
    .errors_o(errors_1p[11])
  );

  // A key RAM of 128 contexts at q = 4 with ReadAllRows: two rows of fakeram7_64x256
  jice_tb_ram_1p_check #(
    .Depth    (128),
    .Width    (1024),
    .ExpCell  ("fakeram7_64x256"),
    .ExpMacros(8),
    .Ops      (Ops),
    .ReadAll  (1'b1)
  ) u_1p_read_all (
    .clk_i   (clk_i),
    .done_o  (done_1p[12]),
    .errors_o(errors_1p[12])
  );

`ifdef JICE_ASAP7_MACROS
  // ReadAllRows: in the cycle after every read, every macro of the grid (not only the addressed
  // row) shows the word its model holds at the row address of that read, so no macro output
  // keeps a word read before a later write. Without ReadAllRows the other row's output is
  // undefined (a new random value from its model) and this check fails.
  localparam int unsigned ReadAllMacroDepth = 64;
  localparam int unsigned ReadAllRows = 2;
  localparam int unsigned ReadAllCols = 4;

  logic [5:0]  read_all_addr;
  bit          read_all_check = 1'b0;
  int unsigned read_all_errors = 0;
  int unsigned read_all_checks = 0;

  always @(posedge clk_i) begin
    read_all_check <= u_1p_read_all.u_dut.req_i && !u_1p_read_all.u_dut.we_i;
    read_all_addr  <= u_1p_read_all.u_dut.addr_i[5:0];
  end

  for (genvar r = 0; r < ReadAllRows; r++) begin : g_read_all_row
    for (genvar c = 0; c < ReadAllCols; c++) begin : g_read_all_col
      always @(negedge clk_i) begin
        if (read_all_check) begin
          read_all_checks++;
          if (u_1p_read_all.u_dut.g_macro.u_macro.g_row[r].g_col[c].g_m1.u_ram.u_model.rdata_q !==
              u_1p_read_all.u_dut.g_macro.u_macro.g_row[r].g_col[c].g_m1.u_ram.u_model.mem_q[
              read_all_addr]) begin
            if (read_all_errors < 10) begin
              $display("tb_jice_ram: ERROR ReadAllRows: macro row %0d column %0d does not show %s",
                       r, c, "the word of the last read");
            end
            read_all_errors++;
          end
        end
      end
    end
  end
`endif

  jice_tb_ram_2p_check #(
    .Depth    (256),
    .Width    (128),
    .ExpCell  ("fakeregfile_128x64"),
    .ExpMacros(4),
    .Ops      (Ops)
  ) u_2p_128x64_grid (
    .clk_i   (clk_i),
    .done_o  (done_2p[0]),
    .errors_o(errors_2p[0])
  );

  jice_tb_ram_2p_check #(
    .Depth    (128),
    .Width    (128),
    .ExpCell  ("fakeregfile_128x64"),
    .ExpMacros(2),
    .Ops      (Ops)
  ) u_2p_rob_zgw (
    .clk_i   (clk_i),
    .done_o  (done_2p[1]),
    .errors_o(errors_2p[1])
  );

  jice_tb_ram_2p_check #(
    .Depth    (100),
    .Width    (100),
    .ExpCell  ("fakeregfile_128x64"),
    .ExpMacros(2),
    .Ops      (Ops)
  ) u_2p_128x64_partial (
    .clk_i   (clk_i),
    .done_o  (done_2p[2]),
    .errors_o(errors_2p[2])
  );

  jice_tb_ram_2p_check #(
    .Depth    (192),
    .Width    (128),
    .ExpCell  ("fakeregfile_64x64"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_2p_64x64_grid (
    .clk_i   (clk_i),
    .done_o  (done_2p[3]),
    .errors_o(errors_2p[3])
  );

  jice_tb_ram_2p_check #(
    .Depth    (300),
    .Width    (100),
    .ExpCell  ("fakeregfile_64x64"),
    .ExpMacros(10),
    .Ops      (Ops)
  ) u_2p_64x64_partial (
    .clk_i   (clk_i),
    .done_o  (done_2p[4]),
    .errors_o(errors_2p[4])
  );

  jice_tb_ram_2p_check #(
    .Depth    (96),
    .Width    (92),
    .ExpCell  ("fakeregfile_32x46"),
    .ExpMacros(6),
    .Ops      (Ops)
  ) u_2p_32x46_grid (
    .clk_i   (clk_i),
    .done_o  (done_2p[5]),
    .errors_o(errors_2p[5])
  );

  jice_tb_ram_2p_check #(
    .Depth    (32),
    .Width    (128),
    .ExpCell  (""),
    .ExpMacros(0),
    .Ops      (Ops)
  ) u_2p_flops (
    .clk_i   (clk_i),
    .done_o  (done_2p[6]),
    .errors_o(errors_2p[6])
  );

  // Rows of 1 bit (the read DMA's error-flag shape): flops with write enables, no clock gate
  jice_tb_ram_2p_check #(
    .Depth    (256),
    .Width    (1),
    .ExpCell  (""),
    .ExpMacros(0),
    .Ops      (Ops)
  ) u_2p_narrow (
    .clk_i   (clk_i),
    .done_o  (done_2p[7]),
    .errors_o(errors_2p[7])
  );

  initial begin
    int unsigned     seed;
    int unsigned     errors = 0;
    longint unsigned cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef JICE_ASAP7_MACROS
    $display("tb_jice_ram: seed %0d, macro mapping (JICE_ASAP7_MACROS)", seed);
`else
    $display("tb_jice_ram: seed %0d, flop mapping", seed);
`endif
    while (!((&done_1p) && (&done_2p)) && (cycles < MaxCycles)) begin
      @(posedge clk_i);
      cycles++;
    end
    if (!((&done_1p) && (&done_2p))) begin
      $display("tb_jice_ram: ERROR watchdog: not done after %0d cycles", cycles);
      errors++;
    end
    foreach (errors_1p[i]) errors += errors_1p[i];
`ifdef JICE_ASAP7_MACROS
    errors += read_all_errors;
    if (read_all_checks < 1000) begin
      $display("tb_jice_ram: ERROR ReadAllRows: %0d macro output checks, at least 1000 needed",
               read_all_checks);
      errors++;
    end
`endif
    foreach (errors_2p[i]) errors += errors_2p[i];
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule : tb_jice_ram
