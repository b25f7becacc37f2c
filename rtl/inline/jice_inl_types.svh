// Inline stream port records whose widths follow the configuration, declared from a jice_cfg_t.
//
// A module declares the ones it uses as localparam types in its parameter port list, for example
// "localparam type jice_inl_beat_t = `JICE_INL_BEAT_T(Cfg)"; modules with equal Cfg get records
// of equal layout. The including scope imports jice_cfg_pkg and jice_pkg.
//
// jice_inl_beat_t, one data beat of a frame after the ingress (PN inserted, start-error frames
//   zeroed, the received ICV of a validated frame stripped): data in bus order, cnt valid bytes
//   from byte 0 (DataBytes except on the last beat; 0 only on the null beat of a validated frame
//   of exactly 16 bytes), last, and on the last beat the MALFORMED end error and the upstream
//   error flag RX_ERR.
// jice_inl_intake_t, one beat as taken from the port, intake FIFO to the head stage of the
//   ingress: data in bus order (bytes whose tkeep was clear zero), cnt valid bytes, last, first
//   (the beat starts a frame), tkeep outside the stream contract (keep_bad), the tuser word (the
//   sideband on a first beat, RX_ERR in bit InlRxErrBit on a last one) and the sideband's
//   MALFORMED start error (sb_bad).
`ifndef JICE_INL_TYPES_SVH
`define JICE_INL_TYPES_SVH

`define JICE_INL_BEAT_T(Cfg) struct packed { \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [jice_beat_cnt_width(Cfg)-1:0] cnt; \
    logic last; \
    logic malformed; \
    logic rx_err; \
  }

`define JICE_INL_INTAKE_T(Cfg) struct packed { \
    logic [(Cfg).DataWidth-1:0] data; \
    logic [jice_beat_cnt_width(Cfg)-1:0] cnt; \
    logic last; \
    logic first; \
    logic keep_bad; \
    jice_sb_t sb; \
    logic sb_bad; \
  }

`endif
