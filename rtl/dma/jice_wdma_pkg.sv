// Internal types and sizes of the write DMA (jice_wdma): the job table, the burst commands of the
// address generator, the tag and completion write requests, and the per-burst records that pair
// write responses with their jobs.
//
// Burst rule: a data burst never crosses a BurstBytes-aligned boundary (16 beats). BurstBytes
// divides 4 KiB, so no burst crosses a page and only the address bits below BurstBytes enter the
// per-burst arithmetic.
package jice_wdma_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_dma_pkg::*;

  // Jobs tracked from write-job acceptance to the completion event; a power of two
  localparam int unsigned WdmaJobs = 2 * MaxJobs;
  localparam int unsigned SeqWidth = $clog2(WdmaJobs);
  // Job pointers carry one wrap bit above the table index
  localparam int unsigned SeqPtrWidth = SeqWidth + 1;
  // Output segments buffered ahead of the address generator
  localparam int unsigned SegFifoDepth = MaxJobs;
  // Bursts committed to AW whose B response has not been processed (all use AWID 0)
  localparam int unsigned MaxWriteBursts = 2 * MaxJobs;

  // Data bursts: 16 beats, aligned to their own size
  localparam int unsigned BurstBytes = AxiMaxBurstBeats * DataBytes;
  localparam int unsigned BurstOffWidth = $clog2(BurstBytes);
  localparam int unsigned BurstIdxWidth = PageOffWidth - BurstOffWidth;  // burst index in a page
  // Bursts of one segment minus one: (BurstBytes - 1 + 65535) / BurstBytes - 1
  localparam int unsigned SegBurstWidth = LenWidth + 1 - BurstOffWidth;

  // Tag and completion writes: at most 16 bytes, placed in the 32-byte window that starts at the
  // 16-byte-aligned address at or below the write address
  localparam int unsigned ShortBeats = 2 * BlockBytes / DataBytes;
  localparam int unsigned ShortIdxWidth = $clog2(ShortBeats);

  typedef logic [SeqWidth-1:0] jice_wdma_seq_t;

  typedef enum logic [1:0] {
    WR_DATA = 2'd0,  // output data burst
    WR_TAG  = 2'd1,  // tag write burst
    WR_CPL  = 2'd2   // completion record burst
  } jice_wdma_kind_e;

  // One burst for the AW channel, from the address generator or the short-write formatter
  typedef struct packed {
    logic [AddrWidth-1:0] addr;  // beat aligned
    logic [3:0]           len;   // beats minus one
    jice_wdma_kind_e      kind;
    jice_wdma_seq_t       seq;   // job slot
    logic                 last;  // WR_DATA: last data burst of the job; WR_TAG: last tag burst
  } jice_wdma_aw_cmd_t;

  // One data burst for the data path (same order as the WR_DATA AW commands)
  typedef struct packed {
    logic [BeatOffWidth-1:0] lo;        // first written byte lane of the first beat
    logic [BeatOffWidth-1:0] hi;        // last written byte lane of the last beat
    logic [BeatOffWidth:0]   first_n;   // bytes of the first beat, 1..DataBytes
    logic [BeatOffWidth:0]   last_n;    // bytes of the last beat (hi + 1)
    logic [3:0]              len;       // beats minus one
    logic                    job_last;  // last data burst of the job
  } jice_wdma_w_cmd_t;

  // Tag or completion write request, job tracker to short-write formatter
  typedef struct packed {
    jice_wdma_kind_e        kind;    // WR_TAG or WR_CPL
    jice_wdma_seq_t         seq;
    logic [AddrWidth-1:0]   addr;    // any alignment
    logic [127:0]           data;    // bus order: byte 0 goes to addr
    logic [BlkCntWidth-1:0] nbytes;  // 1..16
  } jice_wdma_swr_t;

  // Per committed burst, in AW order: the W channel source and the burst length
  typedef struct packed {
    logic       short_src;  // 0: data path, 1: short-write formatter
    logic [3:0] len;        // beats minus one (checked against WLAST)
  } jice_wdma_word_t;

  // Per committed burst, in AW order: what its B response completes
  typedef struct packed {
    jice_wdma_kind_e kind;
    jice_wdma_seq_t  seq;
    logic            last;
  } jice_wdma_brec_t;

  // Job table entry: the write-job fields kept until the completion event, and the job result
  typedef struct packed {
    logic [QueueWidth-1:0] qid;
    logic [IdxWidth-1:0]   idx;
    logic [31:0]           cookie;
    logic [AddrWidth-1:0]  cpl_addr;
    logic [AddrWidth-1:0]  tag_ptr;
    logic [4:0]            tag_len;
    logic                  tag_wr;
    logic                  irq;
    logic [3:0]            dst_segs;
  } jice_wdma_job_t;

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
