// Scheduler stage records whose widths follow the configuration, declared from a jice_cfg_t value.
//
// Each macro is the type of one record; a module declares the records it uses as localparam
// types in its parameter port list (localparam type jice_x_t = `JICE_X_T(Cfg)), so that modules
// with equal Cfg get records of equal layout. The including scope imports jice_cfg_pkg, jice_pkg
// and jice_sched_pkg.
//
// jice_sched_pop_t, descriptor taken from the prefetch buffer (fetch to decode): queue, ring
//   index, prefetch slot, read error of the descriptor, completion ring base of the queue and
//   (index mod ring size) * 16.
// jice_sched_desc_t, decoded and checked descriptor (decode to issue): the descriptor fields; the
//   AAD, text and output pointers are buffers (compact form) or lists (gather form); iv holds
//   words 6 and 7 (inline IV, or the IV pointer in [63:0]); cmac marks an AES-CMAC job (the
//   text is its message, it has no output); status is ST_OK, ST_MALFORMED or ST_DESC_RD_ERR.
// jice_sched_walk_t, list walk of one gather job (issue to list walker); out_list is clear for a
//   job without output (CMAC), whose scatter list is not read.
`ifndef JICE_SCHED_TYPES_SVH
`define JICE_SCHED_TYPES_SVH

`define JICE_SCHED_POP_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [IdxWidth-1:0] idx; \
    logic [jice_sched_slot_width((Cfg).PrefetchDepth)-1:0] slot; \
    logic err; \
    logic [AddrWidth-1:0] cbase; \
    logic [CplOffsWidth-1:0] cpl_offs; \
  }

`define JICE_SCHED_DESC_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [IdxWidth-1:0] idx; \
    logic [jice_ctx_idx_width(Cfg)-1:0] ctx; \
    logic dir; \
    logic gmac; \
    logic cmac; \
    logic gather; \
    logic irq; \
    logic [IvLenWidth-1:0] iv_len; \
    logic [TagLenWidth-1:0] tag_len; \
    logic [LenWidth-1:0] aad_len; \
    logic [LenWidth-1:0] text_len; \
    logic [CookieWidth-1:0] cookie; \
    logic [AddrWidth-1:0] aad_ptr; \
    logic [AddrWidth-1:0] text_ptr; \
    logic [AddrWidth-1:0] out_ptr; \
    logic [AddrWidth-1:0] tag_ptr; \
    logic [127:0] iv; \
    logic [AddrWidth-1:0] cpl_addr; \
    jice_status_e status; \
    jice_mal_e detail; \
  }

`define JICE_SCHED_WALK_T(Cfg) struct packed { \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic [AddrWidth-1:0] aad_ptr; \
    logic [AddrWidth-1:0] text_ptr; \
    logic [AddrWidth-1:0] out_ptr; \
    logic [LenWidth-1:0] aad_len; \
    logic [LenWidth-1:0] text_len; \
    logic out_list; \
  }

`endif
