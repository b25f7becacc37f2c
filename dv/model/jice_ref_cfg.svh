// Configuration seen by the reference model. The defaults are the specification's values of the
// test's configuration (the Spec* constants of jice_tb_cfg_pkg); a test may change them (for
// example fewer contexts) to exercise the checks of the programming model independently of the
// build.
class jice_ref_cfg;

  int unsigned num_contexts;  // contexts; CTX at or above it is ST_MALFORMED (detail 4)
  int unsigned addr_width;    // pointer bits; a bit at or above it is ST_MALFORMED (detail 6)
  bit [2:0]    key_sizes;     // built key sizes {256, 192, 128}
  int unsigned ghash_lanes;   // q: number of H powers held per context

  function new();
    num_contexts = SpecNumContexts;
    addr_width   = jice_ref_spec::AddrWidth;
    key_sizes    = SpecAesKeySizes;
    ghash_lanes  = SpecGhashLanes;
  endfunction

  // Key size built in this configuration
  function bit key_size_built(jice_ref_spec::key_size_e size);
    case (size)
      jice_ref_spec::KEY_128: return key_sizes[0];
      jice_ref_spec::KEY_192: return key_sizes[1];
      jice_ref_spec::KEY_256: return key_sizes[2];
      default: return 1'b0;
    endcase
  endfunction

  // Pointer fits in addr_width bits
  function bit addr_ok(longint unsigned ptr);
    if (addr_width >= 64) return 1'b1;
    return (ptr >> addr_width) == 0;
  endfunction

endclass : jice_ref_cfg
