// Context table as the key-load port leaves it (programming model, "Key-load port"): per context
// whether a key is installed, its size, its key field and its usage policy. request() applies one
// key-load request and returns the response status the engine gives: KLR_BAD_OP for an unknown
// operation, KLR_BAD_CTX for a context number not below NumContexts, KLR_BAD_SIZE for a key size
// not built (checked for installs only); a failing request changes nothing. Zeroize clears the
// key, the policy and the modes the key serves (GCM only after a zeroize). ctx_err marks a
// context whose key word has an uncorrectable ECC error (context store specification, "ECC":
// set by a test's error injection, cleared by the next install or zeroize, which rewrites the
// word).
class jice_ref_ctx_table;

  jice_ref_cfg                      cfg;
  bit                               installed[256];
  jice_ref_spec::key_size_e         key_size [256];
  bit                       [255:0] key      [256];
  jice_ref_spec::policy_t           policy   [256];
  jice_ref_spec::mode_use_t         mode_use [256];
  bit                               ctx_err  [256];

  function new(jice_ref_cfg cfg_i);
    cfg = cfg_i;
    zero_all();
  endfunction

  function void zero_all();
    foreach (installed[i]) begin
      installed[i] = 1'b0;
      key_size[i]  = jice_ref_spec::KEY_128;
      key[i]       = '0;
      policy[i]    = '0;
      mode_use[i]  = jice_ref_spec::UseGcmOnly;
      ctx_err[i]   = 1'b0;
    end
  endfunction

  function jice_ref_spec::kl_status_e request(
    bit [jice_ref_spec::KlOpBits-1:0] op, bit [7:0] ctx, bit [1:0] size, bit [255:0] key_i,
    jice_ref_spec::policy_t policy_i = jice_ref_spec::PolicyAll,
    jice_ref_spec::mode_use_t use_i = jice_ref_spec::UseGcmOnly);
    if (op > jice_ref_spec::KlOpBits'(jice_ref_spec::KL_READ_PN)) return jice_ref_spec::KLR_BAD_OP;
    if (op == jice_ref_spec::KlOpBits'(jice_ref_spec::KL_ZERO_ALL)) begin
      zero_all();
      return jice_ref_spec::KLR_OK;
    end
    if (int'(ctx) >= cfg.num_contexts) return jice_ref_spec::KLR_BAD_CTX;
    // The PN operations change no key; their status follows the PN word (not modelled here)
    if (op >= jice_ref_spec::KlOpBits'(jice_ref_spec::KL_SET_TX_PN)) return jice_ref_spec::KLR_OK;
    if (op == jice_ref_spec::KlOpBits'(jice_ref_spec::KL_ZERO_ONE)) begin
      installed[ctx] = 1'b0;
      key[ctx]       = '0;
      policy[ctx]    = '0;
      mode_use[ctx]  = jice_ref_spec::UseGcmOnly;
      ctx_err[ctx]   = 1'b0;
      return jice_ref_spec::KLR_OK;
    end
    if (size > 2'(jice_ref_spec::KEY_256) || !cfg.key_size_built(jice_ref_spec::key_size_e'(size)))
      return jice_ref_spec::KLR_BAD_SIZE;
    installed[ctx] = 1'b1;
    key_size[ctx]  = jice_ref_spec::key_size_e'(size);
    key[ctx]       = key_i;
    policy[ctx]    = policy_i;
    mode_use[ctx]  = use_i;
    ctx_err[ctx]   = 1'b0;
    return jice_ref_spec::KLR_OK;
  endfunction

  // Install a key directly (test set-up without the port)
  function void install(bit [7:0] ctx, jice_ref_spec::key_size_e size, bit [255:0] key_i,
                        jice_ref_spec::policy_t policy_i = jice_ref_spec::PolicyAll,
                        jice_ref_spec::mode_use_t use_i = jice_ref_spec::UseGcmOnly);
    installed[ctx] = 1'b1;
    mode_use[ctx]  = use_i;
    key_size[ctx]  = size;
    key[ctx]       = key_i;
    policy[ctx]    = policy_i;
    ctx_err[ctx]   = 1'b0;
  endfunction

  // H powers H^1..H^q the install writes into the context
  function jice_ref_hpow hpow(bit [7:0] ctx);
    return jice_ref_hpow::from_key(key[ctx], key_size[ctx], cfg.ghash_lanes);
  endfunction

endclass : jice_ref_ctx_table
