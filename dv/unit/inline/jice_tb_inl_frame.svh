// One frame of the inline port test: the sideband word and ingress bytes the source sends, the
// egress bytes and status the model expects, how the source spaces its beats, and what the
// sink measured.
class jice_tb_inl_frame;

  int unsigned id;
  string kind;  // what the frame exercises, for messages
  sb_t sb;
  bit [7:0] ingress[$];
  // expectation (model)
  bit [7:0] expect_bytes[$];
  es_t expect_flags;
  bit crypto;  // no start error: items and a result
  // source: idle cycles before the first beat, chance of an idle cycle before each later beat
  int unsigned gap_before = 0;
  int unsigned pct_gap = 0;
  // measurements of the source and the sink
  longint unsigned in_first_cycle = 0;
  longint unsigned in_last_cycle = 0;
  int unsigned in_beats = 0;
  bit in_gap_free = 1'b1;
  longint unsigned out_first_cycle = 0;
  longint unsigned out_last_cycle = 0;
  bit measure = 1'b0;  // a latency sample: the port was empty when it arrived

  function string describe();
    return $sformatf(
      "frame %0d (%s, %s, mode %0d, ofs %0d, aad %0d, ctx %0d, %0d bytes)",
      id,
      kind,
      sb.dir ? "validate" : "protect",
      sb.mode,
      sb.conf_offset,
      sb.aad_len,
      sb.ctx,
      ingress.size()
    );
  endfunction

endclass : jice_tb_inl_frame
