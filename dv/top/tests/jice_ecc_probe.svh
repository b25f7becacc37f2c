// Error injection into the context store's RAMs through the test backdoor of the store's
// specification (section "ECC"): a test fills ctx, pn_ram and bits and sets req; jice_ecc_bind
// (bound into jice_ctx by the test directories that list dv/top/tests/jice_ecc_bind.sv) flips
// those bits of the word of context ctx in the storage array of the key RAM (pn_ram = 0) or of
// the PN RAM (pn_ram = 1) at the next core clock edge, in the mapping the build has (flops, or
// the ASAP7 macro models with JICE_ASAP7_MACROS), and clears req. present stays 0 when the bind
// module is not in the build, and a test that needs it then fails.
class jice_ecc_probe;

  static bit          present     = 1'b0;
  static bit          req         = 1'b0;
  static bit          pn_ram;
  static int unsigned ctx;
  static int unsigned bits   [$];
  static int unsigned flips       = 0;  // bits flipped so far

  // Flip the given bits of a word and wait until it is done
  static task flip(bit pn, int unsigned c, int unsigned b[$]);
    pn_ram = pn;
    ctx    = c;
    bits   = b;
    req    = 1'b1;
    wait (!req);
  endtask

endclass : jice_ecc_probe
