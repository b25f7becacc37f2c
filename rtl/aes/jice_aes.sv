// AES forward cipher with on-the-fly key expansion: out_block_o = E(key, ctr).
//
// Cfg.AesUnrolled = 1 builds jice_aes_unrolled (four stages per round, Nmax rounds, one block
// per cycle, fixed latency); 0 builds jice_aes_iter (one round unit, four blocks interleaved,
// in_ready_o backpressure). Cfg.AesKeySizes (bit0 128, bit1 192, bit2 256) sets the sizes built
// and Nmax; every nonzero subset is legal for both implementations. Every block carries its key
// and key size; both may change on every cycle. Block order: byte 0 at [127:120]; key from bit
// 255 down (AES-128 key[255:128], AES-192 key[255:64]). Blocks leave in the order they entered;
// the output has no stall.
// Latency: jice_aes_pkg::jice_aes_latency(Unrolled, KeySizes) cycles from the input transfer
// (fixed when unrolled, an upper bound when iterative); 56 for the unrolled pipeline with
// AES-256 built.
// in_active_i = 0: the slot carries valid and meta only (an item that needs no cipher); no
// stage data or key register is enabled and out_block_o is undefined for it.
`include "jice_assert.svh"
module jice_aes
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_aes_pkg::*;
#(
  parameter jice_cfg_t   Cfg       = JiceCfgZonalGateway,
  parameter int unsigned MetaWidth = 1,
  localparam bit         Unrolled  = Cfg.AesUnrolled,
  localparam bit [2:0]   KeySizes  = Cfg.AesKeySizes
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 test_en_i,    // forces the stage clock gates open (scan)
  // key purge pulse: clears every stage data and key register that holds no active block
  input  logic                 key_purge_i,
  // block input
  input  logic                 in_valid_i,
  output logic                 in_ready_o,
  input  logic                 in_active_i,
  input  jice_aes_op_t         in_op_i,
  input  logic [MetaWidth-1:0] in_meta_i,
  // block output
  output logic                 out_valid_o,
  output logic [127:0]         out_block_o,
  output logic [MetaWidth-1:0] out_meta_o
);

  if (Unrolled) begin : g_unrolled
    jice_aes_unrolled #(
      .Cfg      (Cfg),
      .MetaWidth(MetaWidth)
    ) u_aes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .key_purge_i(key_purge_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_active_i(in_active_i),
      .in_op_i    (in_op_i),
      .in_meta_i  (in_meta_i),
      .out_valid_o(out_valid_o),
      .out_block_o(out_block_o),
      .out_meta_o (out_meta_o)
    );
  end else begin : g_iterative
    jice_aes_iter #(
      .Cfg      (Cfg),
      .MetaWidth(MetaWidth)
    ) u_aes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .key_purge_i(key_purge_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_active_i(in_active_i),
      .in_op_i    (in_op_i),
      .in_meta_i  (in_meta_i),
      .out_valid_o(out_valid_o),
      .out_block_o(out_block_o),
      .out_meta_o (out_meta_o)
    );
  end

  `JICE_STATIC_ASSERT(KeySizesNonzero_A, KeySizes != 3'b000,
                      "Cfg.AesKeySizes must enable a key size")
  `JICE_STATIC_ASSERT(MetaWidth_A, MetaWidth >= 1, "MetaWidth must be at least 1")

  `JICE_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `JICE_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `JICE_ASSERT_KNOWN(KeyPurgeKnown_A, key_purge_i)
  // A block that needs the cipher names a key size that is built in this configuration
  `JICE_ASSERT(KeySizeBuilt_A, in_valid_i && in_active_i |-> jice_aes_size_built(in_op_i.key_size,
                                                                                 KeySizes))

endmodule : jice_aes
