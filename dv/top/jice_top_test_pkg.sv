// Top-level tests of jice_top, one class per included file, and the factory that picks one by
// the name given in +test=NAME.
package jice_top_test_pkg;

  import jice_tb_cfg_pkg::*;
  import jice_env_spec_pkg::*;
  import jice_ref_pkg::*;
  import jice_env_pkg::*;
  // the key-load port's encodings are the specification's, of jice_env_spec_pkg

  `include "jice_test_base.svh"
  `include "jice_sched_probe.svh"
  `include "jice_test_smoke.svh"
  `include "jice_test_directed.svh"
  `include "jice_test_random.svh"
  `include "jice_test_idle_probe.svh"
  `include "jice_test_err_base.svh"
  `include "jice_test_errors.svh"
  `include "jice_test_err_next.svh"
  `include "jice_test_flush.svh"
  `include "jice_test_reset.svh"
  `include "jice_test_reset_domain.svh"
  `include "jice_test_vectors.svh"
  `include "jice_ctx_probe.svh"
  `include "jice_test_inline_base.svh"
  `include "jice_test_perf.svh"
  `include "jice_test_inline_vectors.svh"
  `include "jice_test_inline_replay.svh"
  `include "jice_test_inline_errors.svh"
  `include "jice_test_inline_random.svh"
  `include "jice_test_inline_continuity.svh"
  `include "jice_test_inline_upstream.svh"
  `include "jice_test_inline_sl.svh"
  `include "jice_test_inline_cross.svh"
  `include "jice_test_inline_install.svh"
  `include "jice_test_inline_share.svh"
  `include "jice_test_inline_share_bound.svh"
  `include "jice_test_inline_latency.svh"
  `include "jice_test_inline_latency_kl.svh"
  `include "jice_test_inline_kl_continuity.svh"
  `include "jice_test_regs.svh"
  `include "jice_test_secure.svh"
  `include "jice_test_wrr.svh"
  `include "jice_test_lists.svh"
  `include "jice_test_keys_base.svh"
  `include "jice_test_keys_rotate.svh"
  `include "jice_test_keys_hpow.svh"
  `include "jice_test_keys_policy.svh"
  `include "jice_ecc_probe.svh"
  `include "jice_key_scan.svh"
  `include "jice_test_keys_ecc.svh"
  `include "jice_test_inline_ecc.svh"
  `include "jice_test_keys_zeroize.svh"
  `include "jice_test_rings.svh"
  `include "jice_test_doorbell.svh"
  `include "jice_test_cmac_base.svh"
  `include "jice_test_cmac_vectors.svh"
  `include "jice_test_cmac_random.svh"
  `include "jice_test_inline_xpn.svh"
  `include "jice_test_inline_xpn_thresh.svh"
  // the driver test links the C driver and its DPI-C glue, built only for it (test.conf)
`ifdef JICE_TB_DRIVER
  `include "jice_test_driver.svh"
`endif

  function automatic jice_test_base create_test(string name, jice_env env);
    jice_test_smoke t_smoke;
    jice_test_directed t_directed;
    jice_test_random t_random;
    jice_test_errors t_errors;
    jice_test_err_next t_err_next;
    jice_test_flush t_flush;
    jice_test_reset t_reset;
    jice_test_vectors t_vectors;
    jice_test_perf t_perf;
    jice_test_inline_vectors t_inl_vectors;
    jice_test_inline_replay t_inl_replay;
    jice_test_inline_errors t_inl_errors;
    jice_test_inline_random t_inl_random;
    jice_test_inline_continuity t_inl_continuity;
    jice_test_inline_upstream t_inl_upstream;
    jice_test_inline_sl t_inl_sl;
    jice_test_inline_cross t_inl_cross;
    jice_test_inline_install t_inl_install;
    jice_test_inline_share t_inl_share;
    jice_test_inline_share_bound t_inl_share_bound;
    jice_test_inline_latency t_inl_latency;
    jice_test_inline_latency_kl t_inl_latency_kl;
    jice_test_inline_kl_continuity t_inl_kl_continuity;
    jice_test_reset_domain t_reset_domain;
    jice_test_regs t_regs;
    jice_test_secure t_secure;
    jice_test_wrr t_wrr;
    jice_test_lists t_lists;
    jice_test_keys_rotate t_keys_rotate;
    jice_test_keys_hpow t_keys_hpow;
    jice_test_keys_policy t_keys_policy;
    jice_test_keys_ecc t_keys_ecc;
    jice_test_inline_ecc t_inl_ecc;
    jice_test_keys_zeroize t_keys_zeroize;
    jice_test_rings t_rings;
    jice_test_doorbell t_doorbell;
    jice_test_cmac_vectors t_cmac_vectors;
    jice_test_cmac_random t_cmac_random;
    jice_test_inline_xpn t_inl_xpn;
    jice_test_inline_xpn_thresh t_inl_xpn_thresh;
`ifdef JICE_TB_DRIVER
    jice_test_driver t_driver;
    if (name == "top_driver") begin
      t_driver = new(env);
      return t_driver;
    end
`endif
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
      "top_err_next": begin
        t_err_next = new(env);
        return t_err_next;
      end
      "top_flush": begin
        t_flush = new(env);
        return t_flush;
      end
      "top_reset": begin
        t_reset = new(env);
        return t_reset;
      end
      "top_reset_domain": begin
        t_reset_domain = new(env);
        return t_reset_domain;
      end
      "top_inline_install": begin
        t_inl_install = new(env);
        return t_inl_install;
      end
      "top_inline_share": begin
        t_inl_share = new(env);
        return t_inl_share;
      end
      "top_inline_share_bound": begin
        t_inl_share_bound = new(env);
        return t_inl_share_bound;
      end
      "top_inline_latency": begin
        t_inl_latency = new(env);
        return t_inl_latency;
      end
      "top_inline_latency_kl": begin
        t_inl_latency_kl = new(env);
        return t_inl_latency_kl;
      end
      "top_inline_kl_continuity": begin
        t_inl_kl_continuity = new(env);
        return t_inl_kl_continuity;
      end
      "top_vectors": begin
        t_vectors = new(env);
        return t_vectors;
      end
      "top_perf": begin
        t_perf = new(env);
        return t_perf;
      end
      "top_inline_vectors": begin
        t_inl_vectors = new(env);
        return t_inl_vectors;
      end
      "top_inline_replay": begin
        t_inl_replay = new(env);
        return t_inl_replay;
      end
      "top_inline_errors": begin
        t_inl_errors = new(env);
        return t_inl_errors;
      end
      "top_inline_random": begin
        t_inl_random = new(env);
        return t_inl_random;
      end
      "top_inline_continuity": begin
        t_inl_continuity = new(env);
        return t_inl_continuity;
      end
      "top_inline_upstream": begin
        t_inl_upstream = new(env);
        return t_inl_upstream;
      end
      "top_inline_sl": begin
        t_inl_sl = new(env);
        return t_inl_sl;
      end
      "top_inline_cross": begin
        t_inl_cross = new(env);
        return t_inl_cross;
      end
      "top_regs": begin
        t_regs = new(env);
        return t_regs;
      end
      "top_secure": begin
        t_secure = new(env);
        return t_secure;
      end
      "top_wrr": begin
        t_wrr = new(env);
        return t_wrr;
      end
      "top_lists": begin
        t_lists = new(env);
        return t_lists;
      end
      "top_keys_rotate": begin
        t_keys_rotate = new(env);
        return t_keys_rotate;
      end
      "top_keys_hpow": begin
        t_keys_hpow = new(env);
        return t_keys_hpow;
      end
      "top_keys_policy": begin
        t_keys_policy = new(env);
        return t_keys_policy;
      end
      "top_keys_ecc": begin
        t_keys_ecc = new(env);
        return t_keys_ecc;
      end
      "top_inline_ecc": begin
        t_inl_ecc = new(env);
        return t_inl_ecc;
      end
      "top_keys_zeroize": begin
        t_keys_zeroize = new(env);
        return t_keys_zeroize;
      end
      "top_rings": begin
        t_rings = new(env);
        return t_rings;
      end
      "top_doorbell": begin
        t_doorbell = new(env);
        return t_doorbell;
      end
      "top_cmac_vectors": begin
        t_cmac_vectors = new(env);
        return t_cmac_vectors;
      end
      "top_cmac_random": begin
        t_cmac_random = new(env);
        return t_cmac_random;
      end
      "top_inline_xpn": begin
        t_inl_xpn = new(env);
        return t_inl_xpn;
      end
      "top_inline_xpn_thresh": begin
        t_inl_xpn_thresh = new(env);
        return t_inl_xpn_thresh;
      end
      default: return null;
    endcase
  endfunction

endpackage : jice_top_test_pkg
