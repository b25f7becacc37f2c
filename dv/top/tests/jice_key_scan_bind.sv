// Scanners of the holding registers that can keep key or H material, bound by type into the
// common cells and the units of jice_top (read-only hierarchical references). Each scanner
// registers at time 0 with its group and its word count (jice_key_scan::register); on each scan
// round of jice_top_test_pkg::jice_key_scan it passes its registers, bit 0 first, to
// jice_key_scan::scan_bits, which reports any that holds a pattern (a key, round key or H
// power, or a 64-bit half of one) at any bit offset. Covered, by group:
//   common cells (every instance, both ClockGate variants): jice_fifo entries, jice_spill_reg
//     data registers, jice_ram_1p and jice_ram_2p flop storage and read
//     holds (the flop mapping only: the scanner is generated with the flops; the key RAM is one
//     of them);
//   context store: install working key (jice_ctx key_q) and H powers (jice_ctx hp_pow, the
//     registers of jice_ctx_hpow), formatter response and skid registers and the ECC
//     write-back register (jice_ctx_ram rsp_q, skid_q, scrub_data_q), inline start response
//     (jice_ctx_pn start_ctx_q);
//   formatter: per-entry key banks (jice_fmt_prep g_entry[].key_q), item key and H powers
//     (jice_fmt_item key_q, hpow_q), IV-hash H (jice_fmt_iv_hash iv_hash_h_q);
//   AES key windows: key windows and key S-box stages of every round unit (jice_aes_round
//     s1..s4_key_win_q, s1, s2_key_sbox_q), unrolled and iterative;
//   GHASH powers: power registers (jice_ghash_lookahead hpow_q), lent product result
//     (jice_ghash res_q);
//   GHASH multiplier: every registered operand stage of jice_gf128_mul (g_exp[k].a_q, b_q,
//     reassembled into the 128-bit operand from the half-operand pairs of the stage) and the
//     product p_q;
//   inline port: assembler key and H powers (jice_inl_asm key_q, hpow_q).
// Testbench only; listed in the FILES of top_keys_zeroize and top_keys_zeroize_bc.

// One register (or a concatenation of registers) of Width bits
module jice_key_scan_reg #(
  parameter int unsigned Width = 128,
  parameter string       What  = "register",
  parameter string       Group = "common cells"
) (
  input logic             clk_i,
  input logic [Width-1:0] reg_i
);

  import jice_top_test_pkg::jice_key_scan;

  int unsigned seen = 0;

  initial jice_key_scan::register(Group, 1, Width);

  always @(negedge clk_i) begin
    if (jice_key_scan::round_id != seen) begin
      automatic bit v[$];
      seen = jice_key_scan::round_id;
      for (int unsigned i = 0; i < Width; i++) v.push_back(reg_i[i]);
      jice_key_scan::scan_bits($sformatf("%m (%s)", What), Group, v);
    end
  end

endmodule : jice_key_scan_reg

// Storage of Depth words of Width bits
module jice_key_scan_mem #(
  parameter int unsigned Width = 128,
  parameter int unsigned Depth = 2,
  parameter string       What  = "storage",
  parameter string       Group = "common cells"
) (
  input logic             clk_i,
  input logic [Width-1:0] mem_i [Depth]
);

  import jice_top_test_pkg::jice_key_scan;

  int unsigned seen = 0;

  initial jice_key_scan::register(Group, Depth, Width);

  always @(negedge clk_i) begin
    if (jice_key_scan::round_id != seen) begin
      seen = jice_key_scan::round_id;
      for (int unsigned w = 0; w < Depth; w++) begin
        automatic bit v[$];
        for (int unsigned i = 0; i < Width; i++) v.push_back(mem_i[w][i]);
        jice_key_scan::scan_bits($sformatf("%m (%s, word %0d)", What, w), Group, v);
      end
    end
  end

endmodule : jice_key_scan_mem

// The per-entry key banks of the formatter's preparation stage
module jice_key_scan_fmt_prep #(
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 128
) (
  input logic clk_i
);

  for (genvar i = 0; i < Depth; i++) begin : g_entry_scan
    jice_key_scan_reg #(
      .Width(Width),
      .What ("formatter entry key bank"),
      .Group("formatter")
    ) u_scan (
      .clk_i(clk_i),
      .reg_i(g_entry[i].key_q)
    );
  end

endmodule : jice_key_scan_fmt_prep

// The flop storage and read hold of a RAM wrapper (jice_ram_1p, jice_ram_2p: the read hold is
// rdata_q or rd_data_q), generated only with the flop mapping (g_flops); a macro-mapped RAM has
// no flops to scan.
module jice_key_scan_ram_1p #(
  parameter int unsigned Width    = 128,
  parameter int unsigned Depth    = 2,
  parameter bit          UseMacro = 1'b0
) (
  input logic clk_i
);

  if (!UseMacro) begin : g_flops_scan
    jice_key_scan_mem #(
      .Width(Width),
      .Depth(Depth),
      .What ("RAM words")
    ) u_mem (
      .clk_i(clk_i),
      .mem_i(g_flops.mem)
    );
    jice_key_scan_reg #(
      .Width(Width),
      .What ("RAM read-data hold")
    ) u_hold (
      .clk_i(clk_i),
      .reg_i(g_flops.rdata_q)
    );
  end

endmodule : jice_key_scan_ram_1p

module jice_key_scan_ram_2p #(
  parameter int unsigned Width    = 128,
  parameter int unsigned Depth    = 2,
  parameter bit          UseMacro = 1'b0
) (
  input logic clk_i
);

  if (!UseMacro) begin : g_flops_scan
    jice_key_scan_mem #(
      .Width(Width),
      .Depth(Depth),
      .What ("RAM words")
    ) u_mem (
      .clk_i(clk_i),
      .mem_i(g_flops.mem)
    );
    jice_key_scan_reg #(
      .Width(Width),
      .What ("RAM read-data hold")
    ) u_hold (
      .clk_i(clk_i),
      .reg_i(g_flops.rd_data_q)
    );
  end

endmodule : jice_key_scan_ram_2p

// The operand stages of the GF(2^128) multiplier. Stage k holds 3^k operand pairs of 128 >> k
// bits: pair 3p and 3p + 1 are the low and high halves of pair p of stage k - 1, 3p + 2 their
// sum. The pairs whose index has only the digits 0 and 1 in base 3 are the pieces of the
// stage's 128-bit operand: piece s (bits s * W up) is the pair whose base-3 digits are the
// binary digits of s. Each registered stage is scanned as its two reassembled operands, so H in
// any stage is found whole; the product register is scanned by its own scanner.
module jice_key_scan_mul_stage #(
  parameter int unsigned Level = 0
) (
  input logic                      clk_i,
  input logic [(128 >> Level)-1:0] a_i  [3 ** Level],
  input logic [(128 >> Level)-1:0] b_i  [3 ** Level]
);

  import jice_top_test_pkg::jice_key_scan;

  localparam int unsigned W = 128 >> Level;
  localparam int unsigned Pieces = 1 << Level;

  int unsigned seen = 0;

  // The pair index of piece s: the binary digits of s read in base 3
  function automatic int unsigned piece_index(int unsigned s);
    int unsigned idx;
    int unsigned weight;
    idx    = 0;
    weight = 1;
    for (int unsigned d = 0; d < Level; d++) begin
      if (s[d]) idx += weight;
      weight *= 3;
    end
    return idx;
  endfunction

  initial jice_key_scan::register("GHASH multiplier", 2, 128);

  always @(negedge clk_i) begin
    if (jice_key_scan::round_id != seen) begin
      automatic bit va[$];
      automatic bit vb[$];
      seen = jice_key_scan::round_id;
      for (int unsigned s = 0; s < Pieces; s++) begin
        for (int unsigned i = 0; i < W; i++) begin
          va.push_back(a_i[piece_index(s)][i]);
          vb.push_back(b_i[piece_index(s)][i]);
        end
      end
      jice_key_scan::scan_bits($sformatf("%m (stage %0d operand a, reassembled)", Level),
                               "GHASH multiplier", va);
      jice_key_scan::scan_bits($sformatf("%m (stage %0d operand b, reassembled)", Level),
                               "GHASH multiplier", vb);
    end
  end

endmodule : jice_key_scan_mul_stage

// Every registered operand stage of a jice_gf128_mul (Cuts and CutIn: its register boundaries)
module jice_key_scan_mul #(
  parameter int unsigned    Levels = 4,
  parameter int unsigned    CutIn  = 0,
  parameter longint unsigned Cuts   = 0
) (
  input logic clk_i
);

  for (genvar k = 0; k <= Levels; k++) begin : g_stage_scan
    if (Cuts[CutIn+k]) begin : g_reg_scan
      jice_key_scan_mul_stage #(
        .Level(k)
      ) u_scan (
        .clk_i(clk_i),
        .a_i  (g_exp[k].a_q),
        .b_i  (g_exp[k].b_q)
      );
    end
  end

endmodule : jice_key_scan_mul

// Every scanner runs on the testbench's free-running core clock, not on the unit's clk_i: a
// unit clock that a gate stops while the engine is idle would otherwise skip the idle scans.
`define JICE_KEY_SCAN_CLK tb_jice_top.clk

// Every bind below has the same shape: one scanner per register group. WIDTH is the group's
// width in bits, WHAT names it in the report, REG is the register (or concatenation, bit 0
// first), MEM the storage array and GROUP the scanner's group.
`define JICE_KEY_SCAN_BIND_REG(UNIT, INST, WIDTH, WHAT, REG, GROUP) \
  bind UNIT jice_key_scan_reg #( \
    .Width(WIDTH), \
    .What (WHAT), \
    .Group(GROUP) \
  ) INST ( \
    .clk_i(`JICE_KEY_SCAN_CLK), \
    .reg_i(REG) \
  );

`define JICE_KEY_SCAN_BIND_MEM(UNIT, INST, WIDTH, DEPTH, WHAT, MEM) \
  bind UNIT jice_key_scan_mem #( \
    .Width(WIDTH), \
    .Depth(DEPTH), \
    .What (WHAT), \
    .Group("common cells") \
  ) INST ( \
    .clk_i(`JICE_KEY_SCAN_CLK), \
    .mem_i(MEM) \
  );

// ---------------------------------------------------------------------------------------------
// Common cells
// ---------------------------------------------------------------------------------------------
`JICE_KEY_SCAN_BIND_MEM(jice_fifo, u_key_scan, $bits(T), Depth, "FIFO entries", mem)
`JICE_KEY_SCAN_BIND_REG(jice_spill_reg, u_key_scan, 2 * $bits(T), "spill register data", {
                        a_data_q, b_data_q}, "common cells")

bind jice_ram_1p jice_key_scan_ram_1p #(
  .Width   (Width),
  .Depth   (Depth),
  .UseMacro(UseMacro)
) u_key_scan (.clk_i(`JICE_KEY_SCAN_CLK));

bind jice_ram_2p jice_key_scan_ram_2p #(
  .Width   (Width),
  .Depth   (Depth),
  .UseMacro(UseMacro)
) u_key_scan (.clk_i(`JICE_KEY_SCAN_CLK));

// ---------------------------------------------------------------------------------------------
// Context store
// ---------------------------------------------------------------------------------------------
`JICE_KEY_SCAN_BIND_REG(jice_ctx, u_key_scan, $bits({key_q, hp_pow}),
                        "install working key and H powers", {key_q, hp_pow}, "context store")
`JICE_KEY_SCAN_BIND_REG(jice_ctx_ram, u_key_scan, $bits({rsp_q, skid_q, scrub_data_q}),
                        "formatter response and skid registers, ECC write-back register", {
                        rsp_q, skid_q, scrub_data_q}, "context store")
`JICE_KEY_SCAN_BIND_REG(jice_ctx_pn, u_key_scan, $bits(start_ctx_q),
                        "inline start response record", start_ctx_q, "context store")

// ---------------------------------------------------------------------------------------------
// Formatter
// ---------------------------------------------------------------------------------------------
bind jice_fmt_prep jice_key_scan_fmt_prep #(
  .Depth(Depth),
  .Width($bits(fmt_key_t))
) u_key_scan (.clk_i(`JICE_KEY_SCAN_CLK));

`JICE_KEY_SCAN_BIND_REG(jice_fmt_item, u_key_scan, $bits({key_q, hpow_q}), "item key and H powers",
                        {key_q, hpow_q}, "formatter")
`JICE_KEY_SCAN_BIND_REG(jice_fmt_iv_hash, u_key_scan, $bits(iv_hash_h_q), "IV-hash H", iv_hash_h_q,
                        "formatter")

// ---------------------------------------------------------------------------------------------
// Crypto core
// ---------------------------------------------------------------------------------------------
`JICE_KEY_SCAN_BIND_REG(
  jice_aes_round, u_key_scan, $bits({s1_key_win_q, s2_key_win_q, s3_key_win_q, s4_key_win_q,
                                     s1_key_sbox_q, s2_key_sbox_q}),
  "AES key windows and key S-box stages", {s1_key_win_q, s2_key_win_q, s3_key_win_q, s4_key_win_q,
                                           s1_key_sbox_q, s2_key_sbox_q}, "AES key windows")
`JICE_KEY_SCAN_BIND_REG(jice_ghash_lookahead, u_key_scan, $bits(hpow_q), "GHASH power registers",
                        hpow_q, "GHASH powers")
`JICE_KEY_SCAN_BIND_REG(jice_ghash, u_key_scan, 128, "lent product result", res_q, "GHASH powers")

bind jice_gf128_mul jice_key_scan_mul #(
  .Levels(Levels),
  .CutIn (CutIn),
  .Cuts  (64'(Cuts))
) u_key_scan (.clk_i(`JICE_KEY_SCAN_CLK));

`JICE_KEY_SCAN_BIND_REG(jice_gf128_mul, u_key_scan_p, 128, "multiplier product", p_q,
                        "GHASH multiplier")

// ---------------------------------------------------------------------------------------------
// Inline port
// ---------------------------------------------------------------------------------------------
`JICE_KEY_SCAN_BIND_REG(jice_inl_asm, u_key_scan, $bits({key_q, hpow_q}),
                        "assembler key and H powers", {key_q, hpow_q}, "inline port")

`undef JICE_KEY_SCAN_BIND_REG
`undef JICE_KEY_SCAN_BIND_MEM
`undef JICE_KEY_SCAN_CLK
