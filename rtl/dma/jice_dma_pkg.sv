// AXI4 address arithmetic shared by the read and write DMA engines.
//
// Beats are DataBytes wide (ARSIZE/AWSIZE = log2(DataBytes)), bursts are INCR of at most
// AxiMaxBurstBeats beats and never cross a 4 KiB page. The page widths here do not depend on the
// configuration; the widths that follow the bus width are functions of a jice_cfg_t, from which
// each DMA module declares its own constants. Helpers whose argument or result widths follow the
// bus width (beat offset, burst length, byte mask) are local functions of the modules that use
// them.
package jice_dma_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // Each importer uses a subset of the constants, and each function reads only the configuration
  // fields it needs
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // Address bits below the page number, and the page number
  localparam int unsigned PageOffWidth = $clog2(AxiPageBytes);
  localparam int unsigned PageNumWidth = AddrWidth - PageOffWidth;
  // AXI4 burst length field (beats minus one) and the longest burst
  localparam int unsigned AxiLenWidth = 8;
  localparam logic [3:0] MaxBurstLenM1 = 4'(AxiMaxBurstBeats - 1);

  // Byte offset of an address inside its beat: log2(DataBytes) bits
  function automatic int unsigned jice_dma_beat_off_width(jice_cfg_t cfg);
    return $clog2(cfg.DataWidth / 8);
  endfunction

  // Beat index inside a 4 KiB page
  function automatic int unsigned jice_dma_page_beat_width(jice_cfg_t cfg);
    return PageOffWidth - jice_dma_beat_off_width(cfg);
  endfunction

  // Beats of one segment (1..65535 bytes at any alignment) minus one
  function automatic int unsigned jice_dma_seg_beat_width(jice_cfg_t cfg);
    return LenWidth + 1 - jice_dma_beat_off_width(cfg);
  endfunction

  // A burst of len_m1 + 1 full beats starting at addr crosses a 4 KiB boundary (for assertions):
  // the beat index of addr inside its page plus len_m1 reaches the beats of a page
  function automatic logic jice_dma_crosses_page(jice_cfg_t cfg, logic [AddrWidth-1:0] addr,
                                                 logic [AxiLenWidth-1:0] len_m1);
    int unsigned beat_off_width;
    int unsigned first_beat;
    beat_off_width = jice_dma_beat_off_width(cfg);
    first_beat     = 32'(addr[PageOffWidth-1:0]) >> beat_off_width;
    return (first_beat + 32'(len_m1)) >= (AxiPageBytes >> beat_off_width);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage : jice_dma_pkg
