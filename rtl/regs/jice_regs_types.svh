// Register file crossing messages whose widths follow the configuration, declared from a
// jice_cfg_t value.
//
// Each macro is the type of one message; a module declares the messages it uses as localparam
// types in its parameter port list (localparam type jice_x_t = `JICE_X_T(Cfg)), so that modules
// with equal Cfg get messages of equal layout. The including scope imports jice_cfg_pkg, jice_pkg
// and jice_regs_pkg.
//
// jice_regs_req_t, request from the APB domain to the core-domain register block: operation,
//   queue, PPROT[1] of the access (non-secure), and for writes the register value already
//   masked to its fields.
// jice_regs_evt_t, interrupt causes collected in the core domain since the previous message, and
//   the first error and PN threshold event among them: cpl, per queue, the coalescing of the
//   queue raised CPL; err, a status other than ST_OK and ST_AUTH_FAIL; auth, ST_AUTH_FAIL;
//   inl_pn, a PN threshold event of the inline port, pn_ctx the context of the first one;
//   stale, a dropped AXI4 response; ctx_ecc, an uncorrectable error in a context word read;
//   info_valid, the info_* fields hold the first error of this message.
`ifndef JICE_REGS_TYPES_SVH
`define JICE_REGS_TYPES_SVH

`define JICE_REGS_REQ_T(Cfg) struct packed { \
    jice_regs_op_e op; \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic nonsecure; \
    logic [31:0] data; \
  }

`define JICE_REGS_EVT_T(Cfg) struct packed { \
    logic [(Cfg).NumQueues-1:0] cpl; \
    logic err; \
    logic auth; \
    logic inl_pn; \
    logic stale; \
    logic ctx_ecc; \
    logic [CtxWidth-1:0] pn_ctx; \
    logic info_valid; \
    jice_status_e info_status; \
    jice_mal_e info_detail; \
    logic [jice_queue_width(Cfg)-1:0] info_qid; \
    logic [IdxWidth-1:0] info_idx; \
  }

`endif
