// State of the context store inside jice_top, as jice_ctx_bind (bound into jice_ctx by the test
// directories that list dv/top/tests/jice_ctx_bind.sv) copies it on every core clock edge: the
// store is computing the H powers of an install (the context keeps serving its old key), and
// the context of the operation. hpow_cycles counts the cycles spent in that state, inl_starts
// the inline frame starts the store took per context (each is the frame's read of its context).
// A test reads
// the copies through the static members; present stays 0 when the bind module is not in the
// build, and a test that needs the probe then fails.
class jice_ctx_probe;

  static bit                    present           = 1'b0;
  static bit                    hpow;
  static bit              [7:0] op_ctx;
  static longint unsigned       hpow_cycles       = 0;
  // inline frame starts taken by the store (its start-request handshake), per context, counted
  // out of reset only and never cleared
  static int unsigned           inl_starts [256];

endclass : jice_ctx_probe
