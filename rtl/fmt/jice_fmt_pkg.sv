// Job formatter definitions: the records that travel between the formatter's request side, its
// IV-hash sequencer and its item generator, and the helpers that build blocks.
//
// Byte order follows jice_pkg: bus order on the read stream, block order on every block that
// leaves the formatter.
package jice_fmt_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // Blocks of one stream of up to 65535 bytes: 0..4096
  localparam int unsigned BlkNumWidth = LenWidth - 4 + 1;
  // Blocks of one data hash: AAD blocks + text blocks + the length block, 1..8193
  localparam int unsigned HashNumWidth = BlkNumWidth + 1;
  // Blocks of one IV hash: IV blocks (1..4) + the length block, 2..5
  localparam int unsigned IvBlkNumWidth = 3;
  // IV lengths
  localparam logic [6:0] IvLen96 = 7'd12;  // 96-bit IV: J0 = IV || 0^31 || 1
  localparam logic [6:0] IvLenInlineMax = 7'(IvInlineBytes);

  // Job record from the intake to the IV-hash sequencer and the item generator
  typedef struct packed {
    logic [JobTagWidth-1:0] job;
    jice_status_e           status;     // status from the scheduler
    jice_mal_e              detail;
    logic                   verify;     // decryption: the expected tag is read and compared
    logic [6:0]             iv_len;
    logic [127:0]           iv_blk;     // inline IV in block order, zero past iv_len
    logic [LenWidth-1:0]    aad_len;
    logic [LenWidth-1:0]    text_len;
    logic [BlkNumWidth-1:0] aad_blks;   // ceil(aad_len / 16)
    logic [BlkNumWidth-1:0] text_blks;  // ceil(text_len / 16)
    logic [4:0]             tag_len;
  } fmt_job_t;

  // Job record of the read-request sequencer
  typedef struct packed {
    logic [JobTagWidth-1:0] job;
    logic                   iv_rd;      // IV longer than the inline field: read it at iv_ptr
    logic [6:0]             iv_len;
    logic [AddrWidth-1:0]   iv_ptr;
    logic [3:0]             aad_segs;
    logic [3:0]             text_segs;
    logic                   tag_rd;     // decryption: read the expected tag at tag_ptr
    logic [4:0]             tag_len;
    logic [AddrWidth-1:0]   tag_ptr;
  } fmt_rdjob_t;

  // One 16-byte block of a read stream, assembled from one or two bus words
  typedef struct packed {
    logic [127:0]           data;    // block order, zero past nbytes
    logic [BlkCntWidth-1:0] nbytes;  // 1..16
    logic                   last;    // last block of the stream
    logic                   err;     // a word of the block carried a read error
    jice_rd_client_e        client;
    logic [UserWidth-1:0]   user;
  } fmt_blk_t;

  // Bus-order word with the bytes at and above nbytes cleared
  function automatic logic [DataWidth-1:0] fmt_mask_word(logic [DataWidth-1:0] data,
                                                         logic [BeatCntWidth-1:0] nbytes);
    logic [DataWidth-1:0] y;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      y[8*i+:8] = (BeatCntWidth'(i) < nbytes) ? data[8*i+:8] : 8'h00;
    end
    return y;
  endfunction

  // GHASH multiplier power of a block with n blocks left in its hash (itself included)
  function automatic logic [PowWidth-1:0] fmt_pow(logic [HashNumWidth-1:0] left);
    logic [PowWidth-1:0] p;
    if (left >= HashNumWidth'(GhashLanes)) begin
      p = PowWidth'(GhashLanes);
    end else begin
      p = left[PowWidth-1:0];
    end
    return p;
  endfunction

  // Number of 16-byte blocks of len bytes
  function automatic logic [BlkNumWidth-1:0] fmt_blocks(logic [LenWidth-1:0] len);
    return BlkNumWidth'(len[LenWidth-1:4]) + BlkNumWidth'(|len[3:0]);
  endfunction

endpackage : jice_fmt_pkg
