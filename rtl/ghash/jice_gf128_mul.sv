// GF(2^128) multiplier of GCM: p = a * b mod x^128 + x^7 + x^2 + x + 1, pipelined in MulStages.
//
// Operands and product are in GCM bit order (NIST SP 800-38D, section 6.3): bit 127 of the
// vector is the coefficient of x^0. The product is a recursive Karatsuba-Ofman decomposition
// (128 -> 64 -> 32 -> 16 -> 8 bits, 81 schoolbook 8x8 leaves), the combination of the partial
// products level by level, and a two-fold reduction. Registers sit at the boundaries chosen by
// jice_ghash_pkg::jice_gf128_cuts for MulStages (table and stage depths: "GHASH unit", section
// "Register placement per L"); the product register is always the last.
// Latency: MulStages cycles from in_valid_i to out_valid_o; one operand pair per cycle; no stall.
// Each register bank runs on its own clock gate, open for the slot it captures (the first bank:
// in_gate_i, a superset of in_valid_i from shallow logic); no bank has an enable multiplexer.
// A bank whose gate opens without a slot loads zero, so purge_i (which opens every gate) leaves
// no operand or product (H powers) behind the last slot. Only the valid bits are reset.
// Handshakes: none; in_valid_i and out_valid_o are per-cycle valids without ready.
`include "jice_assert.svh"
module jice_gf128_mul
  import jice_ghash_pkg::*;
#(
  parameter int unsigned MulStages = 2
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         test_en_i,   // forces the bank clock gates open
  input  logic         purge_i,     // clear the banks that capture no slot (key purge)
  // operands
  input  logic         in_gate_i,   // clock enable of the first bank: high whenever in_valid_i is
  input  logic         in_valid_i,
  input  logic [127:0] a_i,
  input  logic [127:0] b_i,
  // product, MulStages cycles later
  output logic         out_valid_o,
  output logic [127:0] p_o
);

  `JICE_STATIC_ASSERT(MulStagesRange_A, MulStages >= 1 && MulStages <= MaxMulStages,
                      "MulStages must be 1..8")

  localparam int unsigned Levels = KaraLevels;  // Karatsuba levels above the leaves
  localparam int unsigned LeafBits = 128 >> KaraLevels;  // schoolbook leaf width
  localparam logic [NumCuts-1:0] Cuts = jice_gf128_cuts(MulStages);

  // Lowest register boundary (NumCuts: none, the product register is the first bank)
  function automatic int unsigned first_cut(logic [NumCuts-1:0] cuts);
    for (int unsigned i = 0; i < NumCuts; i++) begin
      if (cuts[i]) return i;
    end
    return NumCuts;
  endfunction

  localparam int unsigned FirstCut = first_cut(Cuts);

  // The first bank takes in_gate_i; the leaf and combination banks take their own valid
  `JICE_STATIC_ASSERT(FirstCut_A, (FirstCut < CutLeaf) || (FirstCut == NumCuts),
                      "jice_gf128_cuts: the first register must be an expansion boundary")

  function automatic int unsigned pow3(int unsigned k);
    int unsigned r;
    r = 1;
    for (int unsigned i = 0; i < k; i++) begin
      r = r * 3;
    end
    return r;
  endfunction

  // Schoolbook carry-less product of two leaf operands (polynomial order)
  function automatic logic [2*LeafBits-2:0] clmul_leaf(logic [LeafBits-1:0] a,
                                                       logic [LeafBits-1:0] b);
    logic [2*LeafBits-2:0] r;
    r = '0;
    for (int unsigned i = 0; i < LeafBits; i++) begin
      for (int unsigned j = 0; j < LeafBits; j++) begin
        r[i+j] = r[i+j] ^ (a[i] & b[j]);
      end
    end
    return r;
  endfunction

  // Reduction of a 255-bit product (polynomial order): x^128 = x^7 + x^2 + x + 1, folded twice
  function automatic logic [127:0] gf_reduce(logic [254:0] c);
    logic [133:0] t;
    logic [5:0]   g;
    logic [127:0] r;
    t = {6'b0, c[127:0]};
    t = t ^ {7'b0, c[254:128]};
    t = t ^ {6'b0, c[254:128], 1'b0};
    t = t ^ {5'b0, c[254:128], 2'b0};
    t = t ^ {c[254:128], 7'b0};
    g = t[133:128];
    r = t[127:0];
    r = r ^ {122'b0, g};
    r = r ^ {121'b0, g, 1'b0};
    r = r ^ {120'b0, g, 2'b0};
    r = r ^ {115'b0, g, 7'b0};
    return r;
  endfunction

  function automatic logic [127:0] bit_reverse(logic [127:0] x);
    logic [127:0] y;
    for (int unsigned i = 0; i < 128; i++) begin
      y[i] = x[127-i];
    end
    return y;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Operand expansion. Level k holds 3^k operand pairs of 128 >> k bits; pair p of level k - 1
  // gives pairs 3p (low halves), 3p + 1 (high halves) and 3p + 2 (sum of the halves).
  // Boundary CutIn + k registers the pairs of level k.
  // -----------------------------------------------------------------------------------------------
  for (genvar k = 0; k <= Levels; k++) begin : g_exp
    localparam int unsigned W = 128 >> k;
    localparam int unsigned P = pow3(k);
    localparam int unsigned B = CutIn + k;
    logic [W-1:0] a_d[P];
    logic [W-1:0] b_d[P];
    logic [W-1:0] a_q[P];
    logic [W-1:0] b_q[P];
    logic         vld_d;
    logic         vld_q;

    if (k == 0) begin : g_src
      assign vld_d  = in_valid_i;
      assign a_d[0] = bit_reverse(a_i);
      assign b_d[0] = bit_reverse(b_i);
    end else begin : g_split
      assign vld_d = g_exp[k-1].vld_q;
      for (genvar p = 0; p < P / 3; p++) begin : g_pair
        assign a_d[3*p]   = g_exp[k-1].a_q[p][W-1:0];
        assign a_d[3*p+1] = g_exp[k-1].a_q[p][2*W-1:W];
        assign a_d[3*p+2] = g_exp[k-1].a_q[p][W-1:0] ^ g_exp[k-1].a_q[p][2*W-1:W];
        assign b_d[3*p]   = g_exp[k-1].b_q[p][W-1:0];
        assign b_d[3*p+1] = g_exp[k-1].b_q[p][2*W-1:W];
        assign b_d[3*p+2] = g_exp[k-1].b_q[p][W-1:0] ^ g_exp[k-1].b_q[p][2*W-1:W];
      end
    end

    if (Cuts[B]) begin : g_reg
      logic         reg_vld_q;
      logic         bank_en;
      logic         bank_clk;
      logic [W-1:0] a_in[P];
      logic [W-1:0] b_in[P];
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          reg_vld_q <= 1'b0;
        end else begin
          reg_vld_q <= vld_d;
        end
      end
      for (genvar p = 0; p < P; p++) begin : g_in
        assign a_in[p] = vld_d ? a_d[p] : '0;
        assign b_in[p] = vld_d ? b_d[p] : '0;
      end
      assign bank_en = ((B == FirstCut) ? in_gate_i : vld_d) || purge_i;
      jice_clk_gate u_bank_cg (
        .clk_i    (clk_i),
        .en_i     (bank_en),
        .test_en_i(test_en_i),
        .clk_o    (bank_clk)
      );
      // The first bank's gate opens on the coarse enable: a cycle without a slot loads zero
      // (no later stage reads it, as the valid travels beside the bank)
      always_ff @(posedge bank_clk) begin
        a_q <= a_in;
        b_q <= b_in;
      end
      assign vld_q = reg_vld_q;
    end else begin : g_wire
      assign vld_q = vld_d;
      assign a_q   = a_d;
      assign b_q   = b_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Leaves: 3^Levels schoolbook products of LeafBits x LeafBits (boundary CutLeaf)
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NumLeaves = pow3(Levels);
  localparam int unsigned LeafProdBits = 2 * LeafBits - 1;

  logic [LeafProdBits-1:0] leaf_d[NumLeaves];
  logic [LeafProdBits-1:0] leaf_q[NumLeaves];
  logic                    leaf_vld_q;

  for (genvar p = 0; p < NumLeaves; p++) begin : g_leaf
    assign leaf_d[p] = clmul_leaf(g_exp[Levels].a_q[p], g_exp[Levels].b_q[p]);
  end

  if (Cuts[CutLeaf]) begin : g_leaf_reg
    logic                    reg_vld_q;
    logic                    bank_clk;
    logic [LeafProdBits-1:0] leaf_in[NumLeaves];
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reg_vld_q <= 1'b0;
      end else begin
        reg_vld_q <= g_exp[Levels].vld_q;
      end
    end
    for (genvar p = 0; p < NumLeaves; p++) begin : g_in
      assign leaf_in[p] = g_exp[Levels].vld_q ? leaf_d[p] : '0;
    end
    // The leaves are never the first boundary (jice_gf128_cuts registers an earlier one)
    jice_clk_gate u_bank_cg (
      .clk_i    (clk_i),
      .en_i     (g_exp[Levels].vld_q || purge_i),
      .test_en_i(test_en_i),
      .clk_o    (bank_clk)
    );
    always_ff @(posedge bank_clk) begin
      leaf_q <= leaf_in;
    end
    assign leaf_vld_q = reg_vld_q;
  end else begin : g_leaf_wire
    assign leaf_vld_q = g_exp[Levels].vld_q;
    assign leaf_q     = leaf_d;
  end

  // -----------------------------------------------------------------------------------------------
  // Combination. Level k holds 3^k products of 2 * (128 >> k) - 1 bits, made from the three
  // children p0 = lo * lo, p2 = hi * hi, p1 = (lo + hi) * (lo + hi) of level k + 1:
  //   prod = p0 + (p1 + p0 + p2) * x^(W/2) + p2 * x^W.
  // Boundary CutCmb0 + (Levels - 1 - k) registers the products of level k.
  // -----------------------------------------------------------------------------------------------
  for (genvar k = Levels - 1; k >= 0; k--) begin : g_cmb
    localparam int unsigned W = 128 >> k;  // operand width of this level
    localparam int unsigned H = W / 2;  // operand width of the children
    localparam int unsigned CW = 2 * H - 1;  // child product width
    localparam int unsigned PW = 2 * W - 1;  // product width
    localparam int unsigned P = pow3(k);
    localparam int unsigned B = CutCmb0 + (Levels - 1 - k);
    logic [PW-1:0] prod_d[P];
    logic [PW-1:0] prod_q[P];
    logic [CW-1:0] child[3*P];
    logic          vld_d;
    logic          vld_q;

    if (k == Levels - 1) begin : g_from_leaf
      assign vld_d = leaf_vld_q;
      for (genvar c = 0; c < 3 * P; c++) begin : g_child
        assign child[c] = leaf_q[c];
      end
    end else begin : g_from_cmb
      assign vld_d = g_cmb[k+1].vld_q;
      for (genvar c = 0; c < 3 * P; c++) begin : g_child
        assign child[c] = g_cmb[k+1].prod_q[c];
      end
    end

    for (genvar p = 0; p < P; p++) begin : g_prod
      logic [CW-1:0] mid;
      assign mid       = child[3*p+2] ^ child[3*p] ^ child[3*p+1];
      assign prod_d[p] = {child[3*p+1], 1'b0, child[3*p]} ^ {{H{1'b0}}, mid, {H{1'b0}}};
    end

    if (Cuts[B]) begin : g_reg
      logic          reg_vld_q;
      logic          bank_clk;
      logic [PW-1:0] prod_in[P];
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          reg_vld_q <= 1'b0;
        end else begin
          reg_vld_q <= vld_d;
        end
      end
      for (genvar p = 0; p < P; p++) begin : g_in
        assign prod_in[p] = vld_d ? prod_d[p] : '0;
      end
      // A combination boundary is never the first one (an expansion boundary is registered)
      jice_clk_gate u_bank_cg (
        .clk_i    (clk_i),
        .en_i     (vld_d || purge_i),
        .test_en_i(test_en_i),
        .clk_o    (bank_clk)
      );
      always_ff @(posedge bank_clk) begin
        prod_q <= prod_in;
      end
      assign vld_q = reg_vld_q;
    end else begin : g_wire
      assign vld_q  = vld_d;
      assign prod_q = prod_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Reduction and product register (always present: the last stage)
  // -----------------------------------------------------------------------------------------------
  logic [127:0] red_d;
  logic [127:0] p_in;
  logic [127:0] p_q;
  logic         out_vld_q;
  logic         p_en;
  logic         p_clk;

  assign red_d = bit_reverse(gf_reduce(g_cmb[0].prod_q[0]));
  assign p_in  = g_cmb[0].vld_q ? red_d : '0;
  // With MulStages = 1 the product register is the first bank
  assign p_en  = ((FirstCut == NumCuts) ? in_gate_i : g_cmb[0].vld_q) || purge_i;

  jice_clk_gate u_p_cg (
    .clk_i    (clk_i),
    .en_i     (p_en),
    .test_en_i(test_en_i),
    .clk_o    (p_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_vld_q <= 1'b0;
    end else begin
      out_vld_q <= g_cmb[0].vld_q;
    end
  end

  always_ff @(posedge p_clk) begin
    p_q <= p_in;
  end

  assign out_valid_o = out_vld_q;
  assign p_o         = p_q;

  // The first bank's coarse enable covers every slot
  `JICE_ASSERT(InGate_A, in_valid_i |-> in_gate_i)
  // The number of registers on the path equals MulStages
  `JICE_STATIC_ASSERT(CutCount_A, $countones(Cuts) + 1 == MulStages,
                      "register table does not match MulStages")

endmodule : jice_gf128_mul
