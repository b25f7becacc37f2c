// AXI4 address arithmetic shared by the read and write DMA engines.
//
// Beats are DataBytes wide (ARSIZE/AWSIZE = log2(DataBytes)), bursts are INCR of at most
// AxiMaxBurstBeats beats and never cross a 4 KiB page. Every helper works on the low 12 address
// bits and the beat count, so no helper needs an add over the full address: the next address of
// a burst is an in-page add plus a conditional page increment (jice_dma_next_addr).
package jice_dma_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // Each importer uses a subset of the constants, and the helpers take whole addresses of which
  // they read only the bits below the page number or above the beat offset.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // Byte offset of an address inside its beat
  localparam int unsigned BeatOffWidth = $clog2(DataBytes);
  // Address bits below the page number, and beat index inside a page
  localparam int unsigned PageOffWidth = $clog2(AxiPageBytes);
  localparam int unsigned PageBeatWidth = PageOffWidth - BeatOffWidth;
  localparam int unsigned PageNumWidth = AddrWidth - PageOffWidth;
  // Beats of one segment (1..65535 bytes at any alignment) minus one
  localparam int unsigned SegBeatWidth = LenWidth + 1 - BeatOffWidth;
  // AXI4 burst length field (beats minus one) and size field of a full beat
  localparam int unsigned AxiLenWidth = 8;
  localparam logic [2:0] AxiSizeBeat = 3'(BeatOffWidth);
  localparam logic [3:0] MaxBurstLenM1 = 4'(AxiMaxBurstBeats - 1);

  // Address of the beat holding addr (low BeatOffWidth bits cleared)
  function automatic logic [AddrWidth-1:0] jice_dma_beat_addr(logic [AddrWidth-1:0] addr);
    return {addr[AddrWidth-1:BeatOffWidth], {BeatOffWidth{1'b0}}};
  endfunction

  // Byte offset of addr inside its beat
  function automatic logic [BeatOffWidth-1:0] jice_dma_beat_off(logic [AddrWidth-1:0] addr);
    return addr[BeatOffWidth-1:0];
  endfunction

  // Bytes from addr up to the next 4 KiB boundary, 1..4096
  function automatic logic [PageOffWidth:0] jice_dma_bytes_to_page(logic [AddrWidth-1:0] addr);
    return (PageOffWidth + 1)'(AxiPageBytes) - {1'b0, addr[PageOffWidth-1:0]};
  endfunction

  // Beats from the beat holding addr to the end of its page, minus one (the complement of the
  // beat index inside the page)
  function automatic logic [PageBeatWidth-1:0] jice_dma_page_beats_m1(logic [AddrWidth-1:0] addr);
    return ~addr[PageOffWidth-1:BeatOffWidth];
  endfunction

  // Length field (beats minus one) of the next burst at beat address addr with rem_m1 + 1 beats
  // still to read or write: the least of the maximum burst, the beats to the page end and the
  // beats left
  function automatic logic [3:0] jice_dma_burst_len_m1(logic [AddrWidth-1:0] addr,
                                                       logic [SegBeatWidth-1:0] rem_m1);
    logic [PageBeatWidth-1:0] page_m1;
    logic [3:0]               cap_m1;
    page_m1 = jice_dma_page_beats_m1(addr);
    cap_m1  = (page_m1 < PageBeatWidth'(MaxBurstLenM1)) ? page_m1[3:0] : MaxBurstLenM1;
    return (rem_m1 < SegBeatWidth'(cap_m1)) ? rem_m1[3:0] : cap_m1;
  endfunction

  // Beat address after a burst of len_m1 + 1 beats at beat address addr: an in-page add and a
  // page increment on its carry (the burst never crosses a page, so the carry means the burst
  // ended exactly on the boundary)
  function automatic logic [AddrWidth-1:0] jice_dma_next_addr(logic [AddrWidth-1:0] addr,
                                                              logic [3:0] len_m1);
    logic [PageBeatWidth:0]  beat_sum;
    logic [PageNumWidth-1:0] page;
    beat_sum = {1'b0, addr[PageOffWidth-1:BeatOffWidth]} + (PageBeatWidth + 1)'(len_m1) +
               (PageBeatWidth + 1)'(1);
    page     = addr[AddrWidth-1:PageOffWidth] + PageNumWidth'(beat_sum[PageBeatWidth]);
    return {page, beat_sum[PageBeatWidth-1:0], {BeatOffWidth{1'b0}}};
  endfunction

  // A burst of len_m1 + 1 full beats starting at addr crosses a 4 KiB boundary (for assertions)
  function automatic logic jice_dma_crosses_page(logic [AddrWidth-1:0] addr,
                                                 logic [AxiLenWidth-1:0] len_m1);
    logic [PageBeatWidth+AxiLenWidth:0] last_beat;
    last_beat = (PageBeatWidth + AxiLenWidth + 1)'(addr[PageOffWidth-1:BeatOffWidth]) +
                (PageBeatWidth + AxiLenWidth + 1)'(len_m1);
    return last_beat >= (PageBeatWidth + AxiLenWidth + 1)'(AxiPageBytes / DataBytes);
  endfunction

  // Byte enables of bytes lo..hi of a beat (lo <= hi)
  function automatic logic [DataBytes-1:0] jice_dma_byte_mask(logic [BeatOffWidth-1:0] lo,
                                                              logic [BeatOffWidth-1:0] hi);
    logic [DataBytes-1:0] mask;
    for (int unsigned i = 0; i < DataBytes; i++) begin
      mask[i] = (BeatOffWidth'(i) >= lo) && (BeatOffWidth'(i) <= hi);
    end
    return mask;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage : jice_dma_pkg
