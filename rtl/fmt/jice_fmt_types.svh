// Job formatter records whose widths follow the configuration, declared from a jice_cfg_t value.
//
// Each macro is the type of one record; a module declares the records it uses as localparam
// types in its parameter port list (localparam type jice_x_t = `JICE_X_T(Cfg)), so that modules
// with equal Cfg get records of equal layout. The including scope imports jice_cfg_pkg, jice_pkg
// and jice_fmt_pkg.
//
// fmt_job_t, job record from the intake to the IV-hash sequencer and the item generator: job tag,
//   queue (usage policy check), status and detail from the scheduler, cmac (an AES-CMAC job: the
//   text is its message), verify (decryption or CMAC verify: the expected tag or MAC is read and
//   compared), IV length, the inline IV in block order with the bytes
//   past iv_len cleared, AAD and text lengths and their block counts ceil(len / 16), tag length.
// fmt_rdjob_t, job record of the read-request sequencer: job tag, queue (its ARPROT), iv_rd
//   (IV longer than the inline field: read it at iv_ptr), segment counts, tag_rd (decryption:
//   read the expected tag at tag_ptr).
// fmt_prep_t, job record from the IV-hash sequencer to the item generator: job tag, verify, tag
//   length, the job's status (scheduler status, or the context's and the IV read's), detail,
//   sched_end (one END item), cmac (CMAC items), hashed (J0 is the IV hash, in the J0 queue),
//   the 96-bit IV block,
//   AAD and text lengths and block counts.
// fmt_key_t, key material of a prepared job: key size, key and H powers (all zero when the job
//   may not use its context); for a CMAC job hpow[0] holds the subkey of its last block (K1 or
//   K2 of NIST SP 800-38B) and the other powers are zero.
`ifndef JICE_FMT_TYPES_SVH
`define JICE_FMT_TYPES_SVH

`define JICE_FMT_JOB_T(Cfg) struct packed { \
    logic [jice_job_tag_width(Cfg)-1:0] job; \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    jice_status_e status; \
    jice_mal_e detail; \
    logic cmac; \
    logic verify; \
    logic [IvLenWidth-1:0] iv_len; \
    logic [127:0] iv_blk; \
    logic [LenWidth-1:0] aad_len; \
    logic [LenWidth-1:0] text_len; \
    logic [BlkNumWidth-1:0] aad_blks; \
    logic [BlkNumWidth-1:0] text_blks; \
    logic [TagLenWidth-1:0] tag_len; \
  }

`define JICE_FMT_RDJOB_T(Cfg) struct packed { \
    logic [jice_job_tag_width(Cfg)-1:0] job; \
    logic [jice_queue_width(Cfg)-1:0] qid; \
    logic iv_rd; \
    logic [IvLenWidth-1:0] iv_len; \
    logic [AddrWidth-1:0] iv_ptr; \
    logic [SegCountWidth-1:0] aad_segs; \
    logic [SegCountWidth-1:0] text_segs; \
    logic tag_rd; \
    logic [TagLenWidth-1:0] tag_len; \
    logic [AddrWidth-1:0] tag_ptr; \
  }

`define JICE_FMT_PREP_T(Cfg) struct packed { \
    logic [jice_job_tag_width(Cfg)-1:0] job; \
    logic verify; \
    logic [TagLenWidth-1:0] tag_len; \
    jice_status_e status; \
    jice_mal_e detail; \
    logic sched_end; \
    logic cmac; \
    logic hashed; \
    logic [127:0] iv_blk; \
    logic [LenWidth-1:0] aad_len; \
    logic [LenWidth-1:0] text_len; \
    logic [BlkNumWidth-1:0] aad_blks; \
    logic [BlkNumWidth-1:0] text_blks; \
  }

`define JICE_FMT_KEY_T(Cfg) struct packed { \
    jice_key_size_e key_size; \
    logic [255:0] key; \
    logic [(Cfg).GhashLanes-1:0][127:0] hpow; \
  }

`endif
