// One frame of the inline stream port as the testbench handles it: the sideband word and the
// ingress bytes the source drives, the egress bytes and status flags that the reference model
// (jice_ref_inline) predicts, optionally the bytes and flags of an independent vector, and the
// time stamps the agents record (core clock cycles of the port transfers).
//
// jice_inl_egress_t: a frame as the egress sink saw it: its bytes (tkeep bytes of every beat;
// none for the null beat), the tuser of its last beat, the cycle of every beat, and the pauses
// (cycles inside the frame in which tready was high and no beat was offered).
typedef struct {
  jice_ref_bytes_t bytes;
  bit [jice_ref_spec::EgressStatusBits-1:0] tuser;
  longint unsigned beat_cycle[$];
  int unsigned     pauses;
  bit              null_beat;
} jice_inl_egress_t;

class jice_inl_frame;

  typedef jice_ref_inline::sb_t sb_t;
  typedef jice_ref_inline::flags_t flags_t;

  string           name;
  int unsigned     id;  // position in the ingress order of the test
  sb_t             sb;
  jice_ref_bytes_t ingress;
  jice_key_size_e  key_size;  // of the context when the frame was predicted
  // Source pacing: idle cycles before the first beat, gaps inside the frame
  int unsigned     gap_before;
  bit              gaps_inside;
  // Upstream error flag on the last beat (tuser bit RX_ERR); tkeep bits the source clears
  // (byte indices of the frame, each below the last beat's count: a tkeep violation; ingress
  // holds zero at those bytes, as the port takes them)
  bit              rx_err;
  int unsigned     keep_holes                                                                  [$];
  // Expected egress: from the reference model; from a vector file when has_vec is set
  jice_ref_bytes_t exp_egress;
  flags_t          exp_flags;
  bit              has_vec;
  jice_ref_bytes_t vec_egress;
  flags_t          vec_flags;
  // The flags the test means the frame to get (checked against the model when has_intent)
  bit              has_intent;
  flags_t          intent_flags;
  // Ingress time stamps: cycle of the first and last beat taken, beats taken; idle cycles the
  // source put between the frame's beats by its own choice, cycles the port held tready low
  // while a beat of the frame after its first one was offered
  longint unsigned in_first;
  longint unsigned in_last;
  int unsigned     in_beats;
  int unsigned     src_gaps;
  int unsigned     in_stalls;
  int unsigned     max_stall;  // longest run of tready low on one offered beat, first included
  int unsigned     in_first_wait;  // cycles the first beat was offered before it was taken
  // Back to back with the frame before it on one context (first beat in the cycle after its
  // last one)
  bit              back_to_back;
  // Set by the scoreboard: the frame left the egress, and a check of it failed
  bit              checked;
  bit              failed;

  function new(string name = "frame");
    this.name   = name;
    id          = 0;
    sb          = '0;
    key_size    = KEY_128;
    gap_before  = 0;
    gaps_inside = 1'b0;
    rx_err      = 1'b0;
    exp_flags   = '0;
    has_vec     = 1'b0;
    vec_flags   = '0;
    has_intent  = 1'b0;
    intent_flags = '0;
    in_first    = 0;
    in_last     = 0;
    in_beats    = 0;
    src_gaps    = 0;
    in_stalls   = 0;
    max_stall   = 0;
    in_first_wait = 0;
    back_to_back = 1'b0;
    checked     = 1'b0;
    failed      = 1'b0;
  endfunction

  // Beats of a frame of n bytes on the stream (at least one)
  static function int unsigned beats_of(int unsigned n);
    int unsigned b;
    b = (n + StrbWidth - 1) / StrbWidth;
    return (b == 0) ? 1 : b;
  endfunction

  // The ingress beats were taken on consecutive cycles
  function bit in_consecutive();
    return in_beats != 0 && (in_last - in_first + 1 == longint'(in_beats));
  endfunction

  // The source offered the frame's beats back to back (a MAC receive path), whether or not the
  // port held tready low between them: such a frame must leave without a pause
  function bit src_continuous();
    return in_beats != 0 && src_gaps == 0;
  endfunction

  // Sideband word as the port takes it: the fields in the order and widths of the
  // specification (jice_ref_spec::sideband_t, SidebandWidth bits); the RTL's sideband struct is
  // never copied, and jice_ref_spec_check fails the build when its width or a field differs
  function bit [SidebandWidth-1:0] sideband();
    return SidebandWidth'(sb);
  endfunction

  // A tkeep violation: byte i's tkeep bit cleared (its ingress byte becomes zero)
  function void add_keep_hole(int unsigned i);
    keep_holes.push_back(i);
    ingress[i] = 8'h00;
  endfunction

  function bit keep_err();
    return keep_holes.size() != 0;
  endfunction

  function void expect_flags(flags_t f);
    has_intent   = 1'b1;
    intent_flags = f;
  endfunction

  function string sprint();
    return $sformatf(
      "%s #%0d (ctx %0d %s mode %0d ofs %0d aad %0d pn 0x%08h, %0d bytes)",
      name,
      id,
      sb.ctx,
      jice_env_report::pick(
        sb.dir, "validate", "protect"
      ),
      sb.mode,
      sb.conf_offset,
      sb.aad_len,
      sb.pn,
      ingress.size()
    );
  endfunction

endclass : jice_inl_frame
