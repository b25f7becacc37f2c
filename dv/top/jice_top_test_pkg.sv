// Top-level tests of jice_top, one class per included file, and the factory that picks one by
// the name given in +test=NAME.
package jice_top_test_pkg;

  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_ref_pkg::*;
  import jice_env_pkg::*;

  `include "jice_test_base.svh"
  `include "jice_test_smoke.svh"
  `include "jice_test_directed.svh"
  `include "jice_test_random.svh"
  `include "jice_test_errors.svh"
  `include "jice_test_reset.svh"
  `include "jice_test_vectors.svh"
  `include "jice_test_perf.svh"

  function automatic jice_test_base create_test(string name, jice_env env);
    jice_test_smoke t_smoke;
    jice_test_directed t_directed;
    jice_test_random t_random;
    jice_test_errors t_errors;
    jice_test_reset t_reset;
    jice_test_vectors t_vectors;
    jice_test_perf t_perf;
    case (name)
      "top_smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "top_directed": begin
        t_directed = new(env);
        return t_directed;
      end
      "top_random": begin
        t_random = new(env);
        return t_random;
      end
      "top_errors": begin
        t_errors = new(env);
        return t_errors;
      end
      "top_reset": begin
        t_reset = new(env);
        return t_reset;
      end
      "top_vectors": begin
        t_vectors = new(env);
        return t_vectors;
      end
      "top_perf": begin
        t_perf = new(env);
        return t_perf;
      end
      default: return null;
    endcase
  endfunction

endpackage : jice_top_test_pkg
