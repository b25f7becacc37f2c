// Job formatter definitions: block counts, the block record of the read stream, and the block
// count helper.
//
// Byte order follows jice_pkg: bus order on the read stream, block order on every block that
// leaves the formatter. The job records whose widths follow the configuration are declared in
// each module from its Cfg by jice_fmt_types.svh.
package jice_fmt_pkg;

  import jice_pkg::*;

  // Blocks of one stream of up to 65535 bytes: 0..4096
  localparam int unsigned BlkNumWidth = LenWidth - 4 + 1;
  // Blocks of one data hash: AAD blocks + text blocks + the length block, 1..8193
  localparam int unsigned HashNumWidth = BlkNumWidth + 1;
  // Blocks of one IV hash: IV blocks (1..4) + the length block, 2..5
  localparam int unsigned IvBlkNumWidth = 3;
  // IV lengths
  localparam logic [IvLenWidth-1:0] IvLen96 = IvLenWidth'(12);  // 96-bit IV: J0 = IV || 0^31 || 1
  localparam logic [IvLenWidth-1:0] IvLenInlineMax = IvLenWidth'(IvInlineBytes);

  // One 16-byte block of a read stream, assembled from one or two bus words
  typedef struct packed {
    logic [127:0]           data;    // block order, zero past nbytes
    logic [BlkCntWidth-1:0] nbytes;  // 1..16
    logic                   last;    // last block of the stream
    logic                   err;     // a word of the block carried a read error
    jice_rd_client_e        client;
    logic [UserWidth-1:0]   user;
  } fmt_blk_t;

  // Number of 16-byte blocks of len bytes
  function automatic logic [BlkNumWidth-1:0] fmt_blocks(logic [LenWidth-1:0] len);
    return BlkNumWidth'(len[LenWidth-1:4]) + BlkNumWidth'(|len[3:0]);
  endfunction

endpackage : jice_fmt_pkg
