// Functional coverage of the test plan's cover points, sampled once per checked job.
//
// Cover points: key size x direction x tag length; AAD and text block counts modulo q (q from
// jice_tb_cfg_pkg) crossed, and the bytes of their partial last blocks; IV length classes (12,
// below 12, 13 to 16, over 16); segments per list and buffer alignment (compact or gather,
// aligned or not); the status and malformed detail of the completion record the engine wrote,
// the injected bus error phase, and (cg_bus_err) the phase, place in the burst and response of
// each error response the AXI4 memory agent gave the engine for it. Key-load port: each
// operation (install of each built key size, zeroize one, zeroize all) taken while look-aside
// jobs are outstanding, and the events of an install during the H-power computation (jobs of
// the context and of other contexts waiting, another request waiting in the port), sampled by
// the key tests from the context store's state. get_inst_coverage()
// of each group is printed at the end of a test; bins and crosses go to coverage.dat when the
// testbench is built with --coverage-user.
class jice_coverage;

  localparam int unsigned Q = SpecGhashLanes;

  // Sampled values
  int unsigned key_size;
  int unsigned kind;  // 0 encrypt, 1 decrypt, 2 GMAC
  int unsigned tag_len;
  int unsigned aad_res;  // AAD blocks modulo q
  int unsigned text_res;  // text blocks modulo q
  int unsigned aad_part;  // bytes of the last AAD block (0: no partial block)
  int unsigned text_part;
  int unsigned aad_empty;
  int unsigned text_empty;
  int unsigned iv_class;  // 0: 12, 1: below 12, 2: 13..16, 3: over 16
  int unsigned form;  // 0 compact, 1 gather
  int unsigned segs;  // most segments of the job's lists
  int unsigned unaligned;  // a buffer not on a 16-byte boundary
  int unsigned status;
  int unsigned detail;
  int unsigned err_phase;
  int unsigned queue;
  int unsigned cmac_dir;  // 0 generate, 1 verify
  int unsigned cmac_msg;  // message form (cmac_msg_of)
  // key-load port
  int unsigned key_op;  // install: index of the key size among the built ones; or below
  int unsigned hpow_event;  // 0 jobs of the context, 1 jobs of others, 2 a request queued
  // bus error seen by the AXI4 memory
  int unsigned bus_phase;  // jice_err_phase_e of the job's injected error
  int unsigned bus_beat;  // place in the burst (jice_axi_slave::beat_pos)
  int unsigned bus_resp;  // 0 SLVERR, 1 DECERR

  localparam int unsigned NumKeySizes = $countones(SpecAesKeySizes);
  localparam int unsigned OpZeroOne = 8;
  localparam int unsigned OpZeroAll = 9;
  localparam int unsigned NoRecord = 255;  // status of a job whose record write failed

  covergroup cg_crypto;
    cp_key_size: coverpoint key_size {bins k128 = {0}; bins k192 = {1}; bins k256 = {2};}
    cp_kind: coverpoint kind {bins enc = {0}; bins dec = {1}; bins gmac = {2};}
    cp_tag_len: coverpoint tag_len {bins t[] = {4, 8, 12, 13, 14, 15, 16};}
    x_key_kind_tag: cross cp_key_size, cp_kind, cp_tag_len;
  endgroup

  covergroup cg_lengths;
    cp_aad_res: coverpoint aad_res {bins r[] = {[0 : Q - 1]};}
    cp_text_res: coverpoint text_res {bins r[] = {[0 : Q - 1]};}
    cp_aad_part: coverpoint aad_part {bins full = {0}; bins part[] = {[1 : 15]};}
    cp_text_part: coverpoint text_part {bins full = {0}; bins part[] = {[1 : 15]};}
    cp_aad_empty: coverpoint aad_empty {bins empty = {1}; bins some = {0};}
    cp_text_empty: coverpoint text_empty {bins empty = {1}; bins some = {0};}
    x_res: cross cp_aad_res, cp_text_res;
    x_empty: cross cp_aad_empty, cp_text_empty;
  endgroup

  covergroup cg_iv;
    cp_iv_class: coverpoint iv_class {
      bins iv96 = {0}; bins short_iv = {1}; bins inline_long = {2}; bins pointer = {3};
    }
    cp_key_size_iv: coverpoint key_size {bins k128 = {0}; bins k192 = {1}; bins k256 = {2};}
    x_iv_key: cross cp_iv_class, cp_key_size_iv;
  endgroup

  covergroup cg_layout;
    cp_form: coverpoint form {bins compact = {0}; bins gather = {1};}
    cp_segs: coverpoint segs {bins s[] = {[1 : 8]};}
    cp_unaligned: coverpoint unaligned {bins aligned = {0}; bins unaligned = {1};}
    x_form_align: cross cp_form, cp_unaligned;
  endgroup

  covergroup cg_status;
    cp_status: coverpoint status {
      bins ok = {0};
      bins auth_fail = {1};
      bins rd_err = {2};
      bins wr_err = {3};
      bins malformed = {4};
      bins no_key = {5};
      bins desc_rd_err = {6};
      bins policy = {7};
      bins ctx_err = {8};
      // ST_JOB_ERR (crypto core specification, "Job check at the join"): the tag unit joined a
      // job's info with another job's entry, an internal sequence error (make coverage excludes
      // it with its reason)
      bins job_err = {9};
    }
    cp_detail: coverpoint detail iff (status == 4) {
      bins d1 = {1};
      bins d2 = {2};
      bins d3 = {3};
      bins d4 = {4};
      bins d5 = {5};
      bins d6 = {6};
      bins d7 = {7};
      bins d8_cmac_aad = {8};
      bins d9_cmac_iv = {9};
      bins d10_mac_len = {10};
      bins d11_cmac_gmac = {11};
    }
    cp_err_phase: coverpoint err_phase {bins p[] = {[1 : 9]};}
    cp_queue: coverpoint queue {bins q[] = {[0 : SpecNumQueues - 1]};}
  endgroup

  // AES-CMAC jobs that ran the cipher: key size by direction, every MAC length, the message
  // forms of NIST SP 800-38B (empty, one complete block, one partial block, several blocks ending
  // complete or partial), the verify outcomes; and the CMAC detail codes of ST_MALFORMED
  covergroup cg_cmac;
    cp_cmac_key: coverpoint key_size {bins k128 = {0}; bins k192 = {1}; bins k256 = {2};}
    cp_cmac_dir: coverpoint cmac_dir {bins generate_mac = {0}; bins verify_mac = {1};}
    cp_mac_len: coverpoint tag_len {bins m[] = {[1 : 16]};}
    cp_msg: coverpoint cmac_msg {
      bins empty = {0};
      bins one_full = {1};
      bins one_part = {2};
      bins many_full = {3};
      bins many_part = {4};
    }
    cp_cmac_result: coverpoint status {bins ok = {0}; bins auth_fail = {1};}
    x_cmac_key_dir: cross cp_cmac_key, cp_cmac_dir;
    x_cmac_msg_dir: cross cp_msg, cp_cmac_dir;
  endgroup

  covergroup cg_cmac_mal;
    cp_cmac_detail: coverpoint detail {
      bins d1 = {1};
      bins d4 = {4};
      bins d6 = {6};
      bins d7 = {7};
      bins d8 = {8};
      bins d9 = {9};
      bins d10 = {10};
      bins d11 = {11};
    }
  endgroup

  // Key-load operations under traffic; the key sizes this configuration builds (bins named by
  // their index among them: make coverage judges the bins of each configuration apart)
  covergroup cg_keyload;
    cp_key_op: coverpoint key_op {
      bins install[] = {[0 : NumKeySizes - 1]};
      bins zero_one = {OpZeroOne};
      bins zero_all = {OpZeroAll};
    }
  endgroup

  // Bus errors as the AXI4 memory answered them to the engine (jice_axi_slave.take_err): the
  // phase of the job's buffer that holds the failing bus word, the place of the failing beat in
  // its burst, and the response
  covergroup cg_bus_err;
    cp_bus_phase: coverpoint bus_phase {bins p[] = {[1 : 9]};}
    cp_bus_beat: coverpoint bus_beat {
      bins only_beat = {0}; bins first_beat = {1}; bins middle_beat = {2}; bins last_beat = {3};
    }
    cp_bus_resp: coverpoint bus_resp {bins slverr = {0}; bins decerr = {1};}
  endgroup

  // An install whose H powers are being computed while work waits
  covergroup cg_hpow;
    cp_hpow_event: coverpoint hpow_event {
      bins jobs_same_ctx = {0}; bins jobs_other_ctx = {1}; bins request_queued = {2};
    }
  endgroup

  // the memory agent whose error responses are sampled (set by the env)
  jice_axi_slave slv;

  function new();
    cg_keyload = new();
    cg_hpow    = new();
    cg_crypto  = new();
    cg_lengths = new();
    cg_iv      = new();
    cg_layout  = new();
    cg_status  = new();
    cg_cmac    = new();
    cg_cmac_mal = new();
    cg_bus_err = new();
    slv        = null;
  endfunction

  // Message form of a CMAC job: 0 empty, 1 one complete block, 2 one partial block, 3 several
  // blocks ending complete, 4 several blocks ending partial
  static function int unsigned cmac_msg_of(int unsigned n);
    if (n == 0) return 0;
    if (n <= 16) return (n == 16) ? 1 : 2;
    return (n % 16 == 0) ? 3 : 4;
  endfunction

  static function int unsigned iv_class_of(int unsigned n);
    if (n == 12) return 0;
    if (n < 12) return 1;
    if (n <= 16) return 2;
    return 3;
  endfunction

  // j: the checked job, r: the model's outcome it matched, rec: the completion record the
  // engine wrote (status and detail are taken from it; not when its write failed)
  function void sample_job(jice_job j, jice_ref_result r, const ref jice_ref_bytes_t rec);
    int unsigned ablk;
    int unsigned tblk;
    key_size   = int'(j.key_size);
    kind       = j.gmac ? 2 : (j.dir ? 1 : 0);
    tag_len    = j.tag_len;
    ablk       = (j.aad.size() + 15) / 16;
    tblk       = (j.text.size() + 15) / 16;
    aad_res    = ablk % Q;
    text_res   = tblk % Q;
    aad_part   = j.aad.size() % 16;
    text_part  = j.text.size() % 16;
    aad_empty  = (j.aad.size() == 0);
    text_empty = (j.text.size() == 0);
    iv_class   = iv_class_of(j.iv.size());
    form       = j.gather;
    segs       = 1;
    foreach (j.list_len[k]) if (j.list_len[k] > segs) segs = j.list_len[k];
    if (segs > 8) segs = 8;
    unaligned = 0;
    foreach (j.bufs[b]) if (j.bufs[b].addr[3:0] != 0 && j.bufs[b].len != 0) unaligned = 1;
    status     = NoRecord;
    detail     = 0;
    if (!r.cpl_err && rec.size() == CplBytes) begin
      status = int'(rec[jice_ref_spec::CplStatusLsb/8]);
      detail = int'(rec[jice_ref_spec::CplDetailLsb/8]);
    end
    err_phase  = int'(j.err_phase);
    queue      = j.q;
    sample_bus_err(j);
    if (j.cmac) begin
      cmac_dir = j.dir;
      cmac_msg = cmac_msg_of(j.text.size());
      if (r.status == ST_OK || r.status == ST_AUTH_FAIL) cg_cmac.sample();
      if (r.status == ST_MALFORMED) cg_cmac_mal.sample();
      cg_layout.sample();
      cg_status.sample();
      return;
    end
    // crypto and length points only for jobs that ran the cipher
    if (r.status == ST_OK || r.status == ST_AUTH_FAIL) begin
      cg_crypto.sample();
      cg_lengths.sample();
      cg_iv.sample();
    end
    cg_layout.sample();
    cg_status.sample();
  endfunction

  // The error responses the memory gave on the bus word of the job's injected error, if the
  // engine took any (a phase the job never reached leaves none)
  function void sample_bus_err(jice_job j);
    int unsigned m;
    if (slv == null || j.err_len == 0 || j.err_phase == ERR_NONE) return;
    m = slv.take_err(j.err_addr);
    bus_phase = int'(j.err_phase);
    for (int unsigned p = 0; p < 4; p++) begin
      if (m[p]) begin
        bus_beat = p;
        bus_resp = m[5] && !m[4];
        cg_bus_err.sample();
        if (m[4] && m[5]) begin
          bus_resp = 1;
          cg_bus_err.sample();
        end
      end
    end
  endfunction

  // A key-load operation answered that began while jobs were outstanding
  function void sample_key_op(jice_kl_op_e op, jice_key_size_e size);
    case (op)
      KL_INSTALL: begin
        key_op = 0;
        for (int unsigned k = 0; k < int'(size); k++) key_op += int'(SpecAesKeySizes[k]);
      end
      KL_ZERO_ONE: key_op = OpZeroOne;
      default:     key_op = OpZeroAll;
    endcase
    cg_keyload.sample();
  endfunction

  function void sample_hpow(int unsigned ev);
    hpow_event = ev;
    cg_hpow.sample();
  endfunction

  function void report();
    string msg;
    msg = $sformatf("coverage: crypto %0.1f%%, lengths %0.1f%%, iv %0.1f%%",
                    cg_crypto.get_inst_coverage(), cg_lengths.get_inst_coverage(),
                    cg_iv.get_inst_coverage());
    msg = {msg, $sformatf(", layout %0.1f%%, status %0.1f%%", cg_layout.get_inst_coverage(),
                          cg_status.get_inst_coverage())};
    msg = {msg, $sformatf(", cmac %0.1f%%, cmac details %0.1f%%", cg_cmac.get_inst_coverage(),
                          cg_cmac_mal.get_inst_coverage())};
    msg = {msg, $sformatf(", bus errors %0.1f%%", cg_bus_err.get_inst_coverage())};
    jice_env_report::info(msg);
    jice_env_report::info($sformatf(
                          "coverage: key-load under traffic %0.1f%%, H-power events %0.1f%%",
                          cg_keyload.get_inst_coverage(),
                          cg_hpow.get_inst_coverage()
                          ));
  endfunction

endclass : jice_coverage
