// Key RAM of the context store (jice_ram_1p, one key word per context) and its port: writes of
// the key-load control, frame-start reads of the inline port, context reads of the formatter
// and purge reads, in that priority; the formatter's response register.
//
// A read in cycle t has its word at the RAM output in t + 1, where it is unpacked into the
// formatter's response register or handed to the PN unit (inline frame start) in the same
// cycle, so the RAM output never holds a word that is still needed. While force_zero_i is high
// (zeroize all and the sweep after reset) reads do not use the RAM and return the all-zero
// word: they are answered at full rate while the sweep writes. A formatter read is taken only
// while its response register and the RAM output hold none of its reads, so ready depends on
// registers and the inline read of the cycle. A purge read takes a free port cycle: its word is
// dropped, it only replaces what the RAM output holds. The response register is zeroed when the
// formatter takes it.
// Latency: read taken at t, formatter response valid at t + 2, inline word at t + 1.
// Handshakes: valid/ready on the formatter requests and responses; the response is stable.
`include "jice_assert.svh"
`include "jice_cfg_types.svh"
module jice_ctx_ram
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ctx_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam type jice_ctx_t = `JICE_CTX_T(Cfg),
  localparam int unsigned CtxIdxWidth = jice_ctx_idx_width(Cfg),
  localparam int unsigned CtxWordWidth = jice_ctx_word_width(Cfg.GhashLanes)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // writes of the key-load control (the port is theirs in that cycle)
  input  logic                    wr_valid_i,
  input  logic [CtxIdxWidth-1:0]  wr_ctx_i,
  input  logic [CtxWordWidth-1:0] wr_data_i,
  // reads return the zero word without the RAM (zeroize all, reset sweep); the empty
  // response register is zeroed during the reset sweep
  input  logic                    force_zero_i,
  input  logic                    rsp_clear_i,
  // inline frame-start read (taken when high) and its word in the next cycle
  input  logic                    inl_rd_i,
  input  logic [CtxIdxWidth-1:0]  inl_rd_ctx_i,
  output logic                    inl_word_valid_o,
  output jice_ctx_t               inl_word_ctx_o,
  output logic [CtxSciBits-1:0]   inl_word_sci_o,
  output jice_policy_t            inl_word_policy_o,
  // formatter context reads and responses
  input  logic                    fmt_req_valid_i,
  output logic                    fmt_req_ready_o,
  input  logic [CtxIdxWidth-1:0]  fmt_req_ctx_i,
  output logic                    fmt_rsp_valid_o,
  input  logic                    fmt_rsp_ready_i,
  output jice_ctx_t               fmt_rsp_o,
  output jice_policy_t            fmt_rsp_policy_o,
  // purge read of the RAM output, and a RAM read of this cycle (any requester)
  input  logic                    purge_req_i,
  input  logic [CtxIdxWidth-1:0]  purge_ctx_i,
  output logic                    ram_rd_o
);

  localparam int unsigned NumContexts = Cfg.NumContexts;
  // The RAM wrapper needs two words at least: with one context, address 0 only is used
  localparam int unsigned RamDepth = (NumContexts > 1) ? NumContexts : 2;
  // Key word layout (jice_ctx_pkg)
  localparam int unsigned CtxCtrlLsb = jice_ctx_ctrl_lsb(Cfg.GhashLanes);
  localparam int unsigned CtxSciLsb = CtxCtrlLsb + CtxSciOfs;
  localparam int unsigned CtxPolicyLsb = CtxCtrlLsb + CtxPolicyOfs;
  localparam int unsigned CtxInstalledBit = CtxCtrlLsb + CtxInstalledOfs;
  localparam int unsigned CtxKeySizeLsb = CtxCtrlLsb + CtxKeySizeOfs;

  typedef logic [CtxWordWidth-1:0] ctx_word_t;

  `JICE_STATIC_ASSERT(ContextsCheck_A, (NumContexts >= 1) && (NumContexts <= 256),
                      "Cfg.NumContexts must be 1..256")
  `JICE_STATIC_ASSERT(WordCheck_A, CtxWordWidth >= jice_ctx_used_bits(Cfg.GhashLanes),
                      "key word too narrow for Cfg.GhashLanes H powers")

  // The fields of a key word that the formatter and the inline port use
  function automatic jice_ctx_t ctx_unpack(ctx_word_t w);
    jice_ctx_t c;
    c.ecc_error = 1'b0;
    c.installed = w[CtxInstalledBit];
    c.key_size  = jice_key_size_e'(w[CtxKeySizeLsb+:2]);
    c.key       = w[CtxKeyLsb+:KeyBits];
    for (int unsigned i = 0; i < Cfg.GhashLanes; i++) begin
      c.hpow[i] = w[CtxHpowLsb+BlockBits*i+:BlockBits];
    end
    return c;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the word
  ctx_word_t ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_req;
  logic [CtxIdxWidth-1:0] ram_addr;
  logic inl_ram;  // the inline read uses the RAM
  logic fmt_take;
  logic fmt_ram;  // the formatter read uses the RAM
  logic purge_ram;

  // Read stage registers: whose read the RAM output holds, and reads answered with zero
  logic fmt_c_q;
  logic fmt_c_zero_q;
  logic inl_c_q;
  logic inl_c_zero_q;

  jice_ctx_t word_ctx;
  jice_policy_t word_policy;
  logic [CtxSciBits-1:0] word_sci;

  // Formatter response register
  logic rsp_valid_d;
  logic rsp_valid_q;
  logic rsp_load;
  jice_ctx_t rsp_d;
  jice_ctx_t rsp_q;
  jice_policy_t rsp_policy_d;
  jice_policy_t rsp_policy_q;

  assign inl_ram         = inl_rd_i && !force_zero_i;
  assign fmt_req_ready_o = !rsp_valid_q && !fmt_c_q &&
                           (force_zero_i || (!wr_valid_i && !inl_rd_i));
  assign fmt_take        = fmt_req_valid_i && fmt_req_ready_o;
  assign fmt_ram         = fmt_take && !force_zero_i;
  assign purge_ram       = purge_req_i && !wr_valid_i && !inl_ram && !fmt_ram;

  assign ram_req  = wr_valid_i || inl_ram || fmt_ram || purge_ram;
  assign ram_rd_o = inl_ram || fmt_ram || purge_ram;

  always_comb begin
    ram_addr = purge_ctx_i;
    if (wr_valid_i) begin
      ram_addr = wr_ctx_i;
    end else if (inl_ram) begin
      ram_addr = inl_rd_ctx_i;
    end else if (fmt_ram) begin
      ram_addr = fmt_req_ctx_i;
    end
  end

  jice_ram_1p #(
    .Depth(RamDepth),
    .Width(CtxWordWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (wr_valid_i),
    .addr_i (ram_addr),
    .wdata_i(wr_data_i),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_c_q      <= 1'b0;
      fmt_c_zero_q <= 1'b0;
      inl_c_q      <= 1'b0;
      inl_c_zero_q <= 1'b0;
    end else begin
      fmt_c_q      <= fmt_take;
      fmt_c_zero_q <= fmt_take && force_zero_i;
      inl_c_q      <= inl_rd_i;
      inl_c_zero_q <= inl_rd_i && force_zero_i;
    end
  end

  // The word at the RAM output, unpacked
  assign word_ctx    = ctx_unpack(ram_rdata);
  assign word_policy = jice_policy_t'(ram_rdata[CtxPolicyLsb+:CtxPolicyBits]);
  assign word_sci    = ram_rdata[CtxSciLsb+:CtxSciBits];

  assign inl_word_valid_o  = inl_c_q;
  assign inl_word_ctx_o    = inl_c_zero_q ? '0 : word_ctx;
  assign inl_word_sci_o    = inl_c_zero_q ? '0 : word_sci;
  assign inl_word_policy_o = inl_c_zero_q ? '0 : word_policy;

  // Response register: loaded from the RAM output, zeroed when the formatter takes it (no copy
  // of a key stays behind its job)
  always_comb begin
    rsp_valid_d  = rsp_valid_q;
    rsp_load     = 1'b0;
    rsp_d        = '0;
    rsp_policy_d = '0;
    if (fmt_c_q) begin
      rsp_valid_d = 1'b1;
      rsp_load    = 1'b1;
      if (!fmt_c_zero_q) begin
        rsp_d        = word_ctx;
        rsp_policy_d = word_policy;
      end
    end else if (rsp_valid_q && fmt_rsp_ready_i) begin
      rsp_valid_d = 1'b0;
      rsp_load    = 1'b1;
    end else if (rsp_clear_i && !rsp_valid_q) begin
      rsp_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q        <= rsp_d;
      rsp_policy_q <= rsp_policy_d;
    end
  end

  assign fmt_rsp_valid_o  = rsp_valid_q;
  assign fmt_rsp_o        = rsp_q;
  assign fmt_rsp_policy_o = rsp_policy_q;

  `JICE_ASSERT(ReqStable_A, fmt_req_valid_i && !fmt_req_ready_o |=> fmt_req_valid_i && $stable
                            (fmt_req_ctx_i))
  `JICE_ASSERT(RspStable_A, fmt_rsp_valid_o && !fmt_rsp_ready_i |=> fmt_rsp_valid_o && $stable
                            (fmt_rsp_o) && $stable(fmt_rsp_policy_o))
  // A word reaches the response register only when the register is free
  `JICE_ASSERT(RspFree_A, fmt_c_q |-> !rsp_valid_q)
  // The inline read takes the port only when no write does
  `JICE_ASSERT(InlNoWrite_A, inl_ram |-> !wr_valid_i)
  `JICE_ASSERT(OnePortUser_A, $onehot0({wr_valid_i, inl_ram, fmt_ram, purge_ram}))
  `JICE_ASSERT(ReadRange_A, fmt_take |-> 32'(fmt_req_ctx_i) < NumContexts)
  `JICE_ASSERT(InlReadRange_A, inl_rd_i |-> 32'(inl_rd_ctx_i) < NumContexts)
  `JICE_ASSERT(WriteRange_A, wr_valid_i |-> 32'(wr_ctx_i) < NumContexts)

endmodule : jice_ctx_ram
