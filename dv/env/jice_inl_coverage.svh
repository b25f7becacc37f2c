// Functional coverage of the inline stream port (test plan, inline cover points), sampled per
// checked frame: mode and offset class x direction x frame length in blocks modulo q x key size
// for frames with crypto work; the status flags of every frame; frames of one context back to
// back; and, sampled by the environment from the core's input, an inline frame's J0 item taken
// while a look-aside job is in the middle of its items.
class jice_inl_coverage;

  localparam int unsigned Q = SpecGhashLanes;

  // Sampled values
  int unsigned mode_ofs;  // 0 integrity, 1 conf, 2..5 conf offset 0, 30, 50, other
  int unsigned dir;
  int unsigned len_res;  // ceil(frame bytes / 16) mod q
  int unsigned key_sz;  // key size: 0 AES-128, 1 AES-192, 2 AES-256
  int unsigned flag_bit;  // 0..6 a flag of jice_es_t, 7 none
  int unsigned b2b;
  int unsigned mid_job;

  int unsigned n_b2b;
  int unsigned n_mid_job;

  covergroup cg_inl_frame;
    cp_mode_ofs: coverpoint mode_ofs {
      bins integrity = {0};
      bins conf = {1};
      bins ofs0 = {2};
      bins ofs30 = {3};
      bins ofs50 = {4};
      bins ofs_other = {5};
    }
    cp_dir: coverpoint dir {bins protect = {0}; bins validate = {1};}
    cp_len_res: coverpoint len_res {bins r[] = {[0 : Q - 1]};}
    cp_key: coverpoint key_sz {bins k128 = {0}; bins k192 = {1}; bins k256 = {2};}
    x_mode_dir_res_key: cross cp_mode_ofs, cp_dir, cp_len_res, cp_key;
  endgroup

  covergroup cg_inl_flags;
    cp_flag: coverpoint flag_bit {
      bins icv_fail = {0};
      bins replay_fail = {1};
      bins no_key = {2};
      bins pn_exhaust = {3};
      bins malformed = {4};
      bins policy_fail = {5};
      bins ctx_err = {6};
      bins good = {7};
    }
  endgroup

  covergroup cg_inl_events;
    cp_b2b: coverpoint b2b {bins same_ctx_back_to_back = {1};}
    cp_mid_job: coverpoint mid_job {bins j0_inside_lookaside_job = {1};}
  endgroup

  function new();
    cg_inl_frame  = new();
    cg_inl_flags  = new();
    cg_inl_events = new();
    n_b2b         = 0;
    n_mid_job     = 0;
  endfunction

  function void sample_frame(jice_inl_frame f);
    jice_ref_inline::flags_t fl;
    fl = f.exp_flags;
    // crypto work: no start error (NO_KEY, PN_EXHAUST, POLICY_FAIL, CTX_ERR, sideband MALFORMED)
    if ((fl & 8'b0110_1100) == '0 && !start_malformed(f)) begin
      case (f.sb.mode)
        2'd0: mode_ofs = 0;
        2'd1: mode_ofs = 1;
        default: begin
          case (f.sb.conf_offset)
            7'd0: mode_ofs = 2;
            7'd30: mode_ofs = 3;
            7'd50: mode_ofs = 4;
            default: mode_ofs = 5;
          endcase
        end
      endcase
      dir     = f.sb.dir;
      len_res = ((f.ingress.size() + 15) / 16) % Q;
      key_sz  = int'(f.key_size);
      cg_inl_frame.sample();
    end
    for (int unsigned i = 0; i < 7; i++) begin
      if (fl[i]) begin
        flag_bit = i;
        cg_inl_flags.sample();
      end
    end
    if (fl == '0) begin
      flag_bit = 7;
      cg_inl_flags.sample();
    end
    if (f.back_to_back) begin
      n_b2b++;
      b2b     = 1;
      mid_job = 0;
      cg_inl_events.sample();
    end
  endfunction

  // The frame's MALFORMED comes from its sideband (a start error: no crypto work)
  static function bit start_malformed(jice_inl_frame f);
    jice_ref_inline::sb_t sb;
    sb = f.sb;
    if (sb.mode == 2'd3) return 1'b1;
    if (sb.conf_offset != '0 && sb.mode != jice_ref_inline::ModeConfOfs) return 1'b1;
    if (int'(sb.aad_len) < jice_ref_inline::AadLenMin) return 1'b1;
    if (int'(sb.aad_len) > jice_ref_inline::AadLenMax) return 1'b1;
    if (int'(sb.ctx) >= SpecNumContexts) return 1'b1;
    return sb.reserved[11:1] != '0;  // bit 0: RX_ERR on a one-beat frame
  endfunction

  function void sample_mid_job();
    n_mid_job++;
    b2b     = 0;
    mid_job = 1;
    cg_inl_events.sample();
  endfunction

  function void report();
    jice_env_report::info($sformatf(
                          "inline coverage: frames %0.1f%%, flags %0.1f%%, events %0.1f%% %s",
                          cg_inl_frame.get_inst_coverage(),
                          cg_inl_flags.get_inst_coverage(),
                          cg_inl_events.get_inst_coverage(),
                          $sformatf(
                            "(%0d back to back, %0d J0 inside a look-aside job)", n_b2b, n_mid_job
                          )
                          ));
  endfunction

endclass : jice_inl_coverage
