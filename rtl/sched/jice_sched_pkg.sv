// Scheduler definitions: the issue window, list buffer geometry, the records of the list walk,
// the descriptor field helpers and the prefetch buffer geometry of a configuration.
//
// Descriptor layout and check rules: programming model specification, sections "Descriptor" and
// "Status codes". Field positions come from jice_pkg. The stage records whose widths follow the
// configuration are declared in each module from its Cfg by jice_sched_types.svh.
package jice_sched_pkg;

  import jice_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer: one RAM word per bus word of a descriptor, addressed {queue, slot, beat}
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RingMaskWidth = MaxRingLog2;  // slot bits of the largest ring
  localparam int unsigned CplOffsWidth = MaxRingLog2 + 4;  // slot * 16 bytes

  // Bus words of one descriptor: 4 at 128 bits, 8 at 64 bits
  function automatic int unsigned jice_sched_desc_beats(int unsigned data_width);
    return DescBytes / (data_width / 8);
  endfunction

  // Slot bits of one queue's part of the prefetch buffer (PrefetchDepth slots)
  function automatic int unsigned jice_sched_slot_width(int unsigned prefetch_depth);
    return (prefetch_depth > 1) ? $clog2(prefetch_depth) : 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Issue window: descriptors between the hand-over to decode and the end of their issue (the
  // decode credit). The list walker has as many job slots, so the gather jobs of the window
  // walk their lists concurrently and a walk request always finds a free slot.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IssueWindow = 4;
  localparam int unsigned ListSlotWidth = $clog2(IssueWindow);

  // ---------------------------------------------------------------------------------------------
  // Gather and scatter lists
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumLists = 3;  // AAD, text, output
  localparam int unsigned ListEntWidth = $clog2(MaxListEntries);  // entry index 0..7
  localparam int unsigned ListCntWidth = $clog2(MaxListEntries + 1);
  // List buffer address {slot, list, entry}; list 3 unused
  localparam int unsigned ListRamDepth = IssueWindow * 4 * MaxListEntries;
  localparam int unsigned ListRamAddrWidth = $clog2(ListRamDepth);
  localparam int unsigned PageEntries = AxiPageBytes / ListEntryBytes;  // 256

  // Entries of one list read: the first read of a list takes up to ListReadEntries (32 bytes,
  // enough for most lists, and few read beats for short jobs); the walk continues a longer list
  // with further reads of up to ListReadEntries entries
  localparam int unsigned ListReadEntries = 2;

  typedef enum logic [1:0] {
    LIST_AAD  = 2'd0,
    LIST_TEXT = 2'd1,
    LIST_OUT  = 2'd2
  } jice_list_e;

  // Failure of a list entry found as it lands, stored in place of its pointer. The walk checks
  // an entry in the order of the programming model ("Status codes", lists): read error, then
  // the length (zero, or a sum past the field), then the pointer (bits at or above AddrWidth,
  // kept in a flag beside the entry). The reserved bytes 10..15 of an entry are ignored.
  typedef enum logic {
    ENT_FAIL_ZERO_LEN = 1'b0,  // length 0: MAL_LIST
    ENT_FAIL_RD_ERR   = 1'b1   // a word of the entry returned SLVERR or DECERR: ST_RD_ERR
  } jice_ent_fail_e;

  // One list entry as stored in the list buffer (one 64-bit word). An entry with length 0 is a
  // failed entry and carries its jice_ent_fail_e in pointer bit 0, so a read error needs no
  // flag of its own.
  typedef struct packed {
    logic [AddrWidth-1:0] ptr;  // length 0: jice_ent_fail_e in bit 0
    logic [LenWidth-1:0]  len;
  } jice_list_ent_t;

  // A list chosen from a mask of lists
  typedef struct packed {
    logic       found;
    jice_list_e list;
  } jice_list_sel_t;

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

  // Entries of a list read whose first entry is entry `fetched` of its list and sits at entry
  // page_ent of its 4 KiB page: up to ListReadEntries, never past the page end (no read touches
  // a page the list does not use) nor past the list's MaxListEntries
  function automatic logic [ListCntWidth-1:0] jice_list_read_entries(
    logic [7:0] page_ent, logic [ListCntWidth-1:0] fetched);
    logic [8:0]              to_page_end;  // 1..256
    logic [ListCntWidth-1:0] left;
    logic [ListCntWidth-1:0] n;
    to_page_end = 9'(PageEntries) - {1'b0, page_ent};
    left        = ListCntWidth'(MaxListEntries) - fetched;
    n           = ListCntWidth'(ListReadEntries);
    if (left < n) n = left;
    if (to_page_end < 9'(n)) n = ListCntWidth'(to_page_end);
    return n;
  endfunction

  // First list at or after list `from` (in the order AAD, text, output) set in mask
  function automatic jice_list_sel_t jice_next_list(logic [NumLists-1:0] mask, int unsigned from);
    jice_list_sel_t sel;
    sel = '0;
    for (int unsigned l = NumLists; l > 0; l--) begin
      if ((l - 1 >= from) && mask[l-1]) begin
        sel.found = 1'b1;
        sel.list  = jice_list_e'(l - 1);
      end
    end
    return sel;
  endfunction

  // Ring slot mask of a ring of 2^log2 entries
  function automatic logic [RingMaskWidth-1:0] jice_ring_mask(logic [3:0] log2);
    logic [RingMaskWidth-1:0] mask;
    for (int unsigned i = 0; i < RingMaskWidth; i++) begin
      mask[i] = (4'(i) < log2);
    end
    return mask;
  endfunction

endpackage : jice_sched_pkg
