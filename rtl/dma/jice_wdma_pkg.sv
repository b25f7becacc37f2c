// Internal definitions of the write DMA (jice_wdma) that do not depend on the configuration (burst
// kinds, the W-order record, the completion status rule), and the unit's sizes as functions of a
// jice_cfg_t. The types whose widths follow the configuration (job slot, burst commands, write
// requests, B records) are declared from the configuration by jice_wdma_types.svh.
//
// Burst rule: a data burst never crosses a BurstBytes-aligned boundary (16 beats). BurstBytes
// divides 4 KiB, so no burst crosses a page and only the address bits below BurstBytes enter the
// per-burst arithmetic.
package jice_wdma_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // Each function reads only the configuration fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  // Jobs tracked from write-job acceptance to the completion event; a power of two
  function automatic int unsigned jice_wdma_jobs(jice_cfg_t cfg);
    return 2 * cfg.MaxJobs;
  endfunction

  // Job table index (job slot)
  function automatic int unsigned jice_wdma_seq_width(jice_cfg_t cfg);
    return $clog2(2 * cfg.MaxJobs);
  endfunction

  // Output segments buffered ahead of the address generator
  function automatic int unsigned jice_wdma_seg_fifo_depth(jice_cfg_t cfg);
    return cfg.MaxJobs;
  endfunction

  // Job results held ahead of the tag stage: a result waits there until the B responses of its
  // job's data writes are in (about one write response round trip). At most 16 entries, so the
  // FIFO stays in gated flops.
  function automatic int unsigned jice_wdma_jres_depth(jice_cfg_t cfg);
    return (cfg.MaxJobs < 16) ? cfg.MaxJobs : 16;
  endfunction

  // Bursts committed to AW whose B response has not been processed (all use AWID 0)
  function automatic int unsigned jice_wdma_max_write_bursts(jice_cfg_t cfg);
    return 2 * cfg.MaxJobs;
  endfunction

  // Data bursts: 16 beats, aligned to their own size
  function automatic int unsigned jice_wdma_burst_bytes(jice_cfg_t cfg);
    return AxiMaxBurstBeats * (cfg.DataWidth / 8);
  endfunction

  function automatic int unsigned jice_wdma_burst_off_width(jice_cfg_t cfg);
    return $clog2(AxiMaxBurstBeats * (cfg.DataWidth / 8));
  endfunction

  // Tag and completion writes: at most 16 bytes, placed in the 32-byte window that starts at the
  // 16-byte-aligned address at or below the write address; the window's bus beats
  function automatic int unsigned jice_wdma_short_beats(jice_cfg_t cfg);
    return 2 * BlockBytes / (cfg.DataWidth / 8);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    WR_DATA = 2'd0,  // output data burst
    WR_TAG  = 2'd1,  // tag write burst
    WR_CPL  = 2'd2   // completion record burst
  } jice_wdma_kind_e;

  // Per committed burst, in AW order: the W channel source and the burst length
  typedef struct packed {
    logic       short_src;  // 0: data path, 1: short-write formatter
    logic [3:0] len;        // beats minus one (checked against WLAST)
  } jice_wdma_word_t;

  // Completion status: an error of the job result comes first (it arose earlier in the job),
  // then a write error of the job's data or tag writes
  // Precedence of the programming model: an error of an earlier phase (descriptor, read, no key)
  // from the job result, then a write error, then an authentication failure
  function automatic jice_status_e jice_wdma_cpl_status(jice_status_e res_status, logic wr_err);
    if ((res_status != ST_OK) && (res_status != ST_AUTH_FAIL)) begin
      return res_status;
    end
    return wr_err ? ST_WR_ERR : res_status;
  endfunction

endpackage : jice_wdma_pkg
