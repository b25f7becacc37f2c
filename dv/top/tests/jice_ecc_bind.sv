// Backdoor of the context store's RAMs for ECC error injection, bound into every instance of
// jice_ctx by the bind statement below. When jice_top_test_pkg::jice_ecc_probe::req is set, it
// flips the requested bits of one stored word within two core clock edges through the storage
// array paths of the store's specification (section "ECC", "Test backdoor"), then clears req:
//   key RAM, flops:  u_ram.u_ram.g_flops.g_row[c].u_row.bank_q[b]
//   key RAM, ASAP7:  u_ram.u_ram.g_macro.u_macro.g_row[0].g_col[K].g_mS.u_ram.u_model.mem_q[c][B]
//   PN RAM, flops:   u_pn.u_pn_ram.g_flops.g_row[c].u_row.bank_q[b]
//   PN RAM, ASAP7:   u_pn.u_pn_ram.g_macro.u_macro.g_row[0].g_col[P].g_m4.u_ram.u_model.mem_q[c][Q]
// with K = b / 256, B = b mod 256, P = b / 64, Q = b mod 64; zonal-gateway: key RAM S = 0
// (256x256 macros, four columns), PN RAM S = 4 (256x64 macros, three columns); body-controller:
// key RAM S = 1 (64x256 macros, three columns), PN RAM flops in both mappings. One row in each
// (the contexts fit one macro's words). Testbench only.
module jice_ecc_bind (
  input logic clk_i
);

  import jice_tb_cfg_pkg::*;
  import jice_top_test_pkg::jice_ecc_probe;

  localparam int unsigned MacroBits = 256;  // key RAM macro width, both configurations
  localparam int unsigned KeyCols = (SpecGhashLanes > 2) ? 4 : 3;
  localparam int unsigned PnMacroBits = 64;  // PN RAM macro width at zonal-gateway
  localparam int unsigned PnCols = 3;

  logic go = 1'b0;

  initial jice_ecc_probe::present = 1'b1;

  // Flips, in the word of context jice_ecc_probe::ctx of storage array MEM, every requested bit b
  // for which SEL holds, at bit IDX (SEL and IDX are expressions of b)
  `define JICE_ECC_FLIP(MEM, SEL, IDX) \
  foreach (jice_ecc_probe::bits[i]) begin \
    automatic int unsigned b = jice_ecc_probe::bits[i]; \
    automatic int unsigned c = jice_ecc_probe::ctx; \
    if (SEL) MEM[c][IDX] = ~MEM[c][IDX]; \
  end

  // Flop mapping of RAM wrapper RAM (selected when SEL holds): each row is a clock-gated bank of
  // its own (g_row[r]), so one block per context r flips the requested bits of its row
  `define JICE_ECC_ROW_FLIP(RAM, SEL) \
  for (genvar r = 0; r < SpecNumContexts; r++) begin : g_row \
    always @(posedge clk_i) begin \
      if (go && (SEL) && (jice_ecc_probe::ctx == r)) begin \
        foreach (jice_ecc_probe::bits[i]) begin \
          automatic int unsigned b = jice_ecc_probe::bits[i]; \
          RAM.g_flops.g_row[r].u_row.bank_q[b] = ~RAM.g_flops.g_row[r].u_row.bank_q[b]; \
        end \
      end \
    end \
  end

`ifdef JICE_ASAP7_MACROS
  // One block per column K of the key RAM's macro grid of kind M (g_m0 or g_m1): it takes the
  // requested bits b with b / MacroBits == K, at bit b mod MacroBits of that column's macro
  `define JICE_ECC_KEY_COLUMNS(M) \
  for (genvar k = 0; k < KeyCols; k++) begin : g_key_col \
    always @(posedge clk_i) begin \
      if (go && !jice_ecc_probe::pn_ram) begin \
        `JICE_ECC_FLIP(u_ram.u_ram.g_macro.u_macro.g_row[0].g_col[k].M.u_ram.u_model.mem_q, \
                       b / MacroBits == k, b % MacroBits) \
      end \
    end \
  end

  // macro kind S = 0 at 256 contexts, else S = 1
  if (SpecNumContexts > 64) begin : g_key_m0
    `JICE_ECC_KEY_COLUMNS(g_m0)
  end else begin : g_key_m1
    `JICE_ECC_KEY_COLUMNS(g_m1)
  end
  `undef JICE_ECC_KEY_COLUMNS
  // PN RAM: three fakeram_256x64 macros side by side (S = 4: the 187-bit PN word with its
  // check bits) at 256 contexts; flops at 16 contexts. Column K takes the requested bits b with
  // b / PnMacroBits == K, at bit b mod PnMacroBits of that column's macro.
  if (SpecNumContexts > 64) begin : g_pn_macro_flip
    for (genvar k = 0; k < PnCols; k++) begin : g_pn_col
      always @(posedge clk_i) begin
        if (go && jice_ecc_probe::pn_ram) begin
          `JICE_ECC_FLIP(u_pn.u_pn_ram.g_macro.u_macro.g_row[0].g_col[k].g_m4.u_ram.u_model.mem_q,
                         b / PnMacroBits == k, b % PnMacroBits)
        end
      end
    end
  end else begin : g_pn_flops_flip
    `JICE_ECC_ROW_FLIP(u_pn.u_pn_ram, jice_ecc_probe::pn_ram)
  end
`else
  // flop mapping of both RAMs
  if (1) begin : g_pn_flops_flip
    `JICE_ECC_ROW_FLIP(u_pn.u_pn_ram, jice_ecc_probe::pn_ram)
  end
  if (1) begin : g_key_flops_flip
    `JICE_ECC_ROW_FLIP(u_ram.u_ram, !jice_ecc_probe::pn_ram)
  end
`endif
  `undef JICE_ECC_FLIP
  `undef JICE_ECC_ROW_FLIP

  // A request is taken at a falling edge (go), the bits flip at the next rising edge in every
  // block above, and the request is cleared at the falling edge after it
  always @(negedge clk_i) begin
    if (go) begin
      jice_ecc_probe::flips += jice_ecc_probe::bits.size();
      jice_ecc_probe::req = 1'b0;
      go = 1'b0;
    end else if (jice_ecc_probe::req) begin
      go = 1'b1;
    end
  end

endmodule : jice_ecc_bind

bind jice_ctx jice_ecc_bind u_ecc_bind (.clk_i(clk_i));
