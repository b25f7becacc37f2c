// Scheduler definitions: prefetch buffer geometry, the records passed between the scheduler's
// fetch, decode, list walk and issue stages, and the descriptor field helpers.
//
// Descriptor layout and check rules: programming model specification, sections "Descriptor" and
// "Status codes". Field positions come from jice_pkg.
package jice_sched_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer: one RAM word per bus word of a descriptor, addressed {queue, slot, beat}
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DescBeats = DescBytes / DataBytes;  // 4 (128-bit) or 8 (64-bit)
  localparam int unsigned DescBeatWidth = $clog2(DescBeats);
  localparam int unsigned SlotWidth = (PrefetchDepth > 1) ? $clog2(PrefetchDepth) : 1;
  localparam int unsigned PfCntWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned PfRamDepth = (2 ** QueueWidth) * (2 ** SlotWidth) * DescBeats;
  localparam int unsigned PfRamAddrWidth = $clog2(PfRamDepth);
  // Largest descriptor read: PrefetchDepth descriptors, one segment
  localparam int unsigned FetchBatch = PrefetchDepth;
  localparam int unsigned RingMaskWidth = MaxRingLog2;  // slot bits of the largest ring
  localparam int unsigned CplOffsWidth = MaxRingLog2 + 4;  // slot * 16 bytes

  // ---------------------------------------------------------------------------------------------
  // Gather and scatter lists
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumLists = 3;  // AAD, text, output
  localparam int unsigned ListEntWidth = $clog2(MaxListEntries);  // entry index 0..7
  localparam int unsigned ListCntWidth = $clog2(MaxListEntries + 1);
  localparam int unsigned EntryBeats = ListEntryBytes / DataBytes;  // 1 or 2
  localparam int unsigned ListRamDepth = 4 * MaxListEntries;  // {list, entry}, list 3 unused
  localparam int unsigned ListRamAddrWidth = $clog2(ListRamDepth);
  localparam int unsigned PageEntries = AxiPageBytes / ListEntryBytes;  // 256

  typedef enum logic [1:0] {
    LIST_AAD  = 2'd0,
    LIST_TEXT = 2'd1,
    LIST_OUT  = 2'd2
  } jice_list_e;

  // One list entry as stored in the list buffer, checks precomputed as it lands
  typedef struct packed {
    logic [AddrWidth-1:0] ptr;
    logic [LenWidth-1:0]  len;
    logic                 err;       // a word of the entry returned SLVERR or DECERR
    logic                 rsv_bad;   // reserved bytes 10..15 not zero
    logic                 addr_bad;  // pointer bits at or above AddrWidth set
  } jice_list_ent_t;

  // ---------------------------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------------------------
  // Descriptor taken from the prefetch buffer (fetch to decode)
  typedef struct packed {
    logic [QueueWidth-1:0]   qid;
    logic [IdxWidth-1:0]     idx;
    logic [SlotWidth-1:0]    slot;
    logic                    err;       // descriptor read returned an error
    logic [AddrWidth-1:0]    cbase;     // completion ring base of the queue
    logic [CplOffsWidth-1:0] cpl_offs;  // (idx mod ring size) * 16
  } jice_sched_pop_t;

  // Decoded and checked descriptor (decode to issue)
  typedef struct packed {
    logic [QueueWidth-1:0]  qid;
    logic [IdxWidth-1:0]    idx;
    logic [CtxIdxWidth-1:0] ctx;
    logic                   dir;
    logic                   gmac;
    logic                   gather;
    logic                   irq;
    logic [6:0]             iv_len;
    logic [4:0]             tag_len;
    logic [LenWidth-1:0]    aad_len;
    logic [LenWidth-1:0]    text_len;
    logic [31:0]            cookie;
    logic [AddrWidth-1:0]   aad_ptr;   // AAD buffer, or AAD gather list
    logic [AddrWidth-1:0]   text_ptr;  // text buffer, or text gather list
    logic [AddrWidth-1:0]   out_ptr;   // output buffer, or output scatter list
    logic [AddrWidth-1:0]   tag_ptr;
    logic [127:0]           iv;        // words 6 and 7: inline IV, or IV pointer in [63:0]
    logic [AddrWidth-1:0]   cpl_addr;
    jice_status_e           status;    // ST_OK, ST_MALFORMED or ST_DESC_RD_ERR
    jice_mal_e              detail;
  } jice_sched_desc_t;

  // List walk of one gather job (issue to list walker)
  typedef struct packed {
    logic [QueueWidth-1:0] qid;
    logic [AddrWidth-1:0]  aad_ptr;
    logic [AddrWidth-1:0]  text_ptr;
    logic [AddrWidth-1:0]  out_ptr;
    logic [LenWidth-1:0]   aad_len;
    logic [LenWidth-1:0]   text_len;
  } jice_sched_walk_t;

  // Result of a list walk (list walker to issue); the segments follow when status is ST_OK
  typedef struct packed {
    jice_status_e            status;  // ST_OK, ST_RD_ERR or ST_MALFORMED
    jice_mal_e               detail;
    logic [ListCntWidth-1:0] aad_n;
    logic [ListCntWidth-1:0] text_n;
    logic [ListCntWidth-1:0] out_n;
  } jice_sched_lres_t;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  // Pointer with a bit set at or above AddrWidth
  function automatic logic jice_ptr_high(logic [63:0] ptr);
    logic [63:0] high_mask;
    high_mask = (AddrWidth >= 64) ? 64'd0 : ~((64'd1 << AddrWidth) - 64'd1);
    return |(ptr & high_mask);
  endfunction

  // Ring slot mask of a ring of 2^log2 entries
  function automatic logic [RingMaskWidth-1:0] jice_ring_mask(logic [3:0] log2);
    logic [RingMaskWidth-1:0] mask;
    for (int unsigned i = 0; i < RingMaskWidth; i++) begin
      mask[i] = (4'(i) < log2);
    end
    return mask;
  endfunction

  // Slot of descriptor index idx in the prefetch buffer of its queue
  function automatic logic [SlotWidth-1:0] jice_pf_slot(logic [SlotWidth-1:0] idx_low);
    return (PrefetchDepth > 1) ? idx_low : '0;
  endfunction

endpackage : jice_sched_pkg
