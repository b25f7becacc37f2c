// Probe of design events inside jice_top for the cover points of the test plan's corner cases
// (jice_event_coverage): the testbench connects, by hierarchical name, the look-aside item
// handshake at the crypto core's input (kind flags, byte count, framing, status and the low word
// of the AES counter), the GHASH unit's look-aside stream (a hash's first block taken, a hash
// out, a block ready to issue, a block waiting at the input) and its lent IV-hash slots, and the
// context store's H-power unit (start, done), the context of the key-load operation, the
// formatter's jobs that read that context, the formatter's context reads and a key-load request
// waiting at the port. Read-only: nothing here drives the design.
interface jice_cov_probe_if (
  input logic clk,
  input logic rst_n
);

  // look-aside item taken by the crypto core
  logic        item_take;
  logic        item_j0;  // kind: E(K, J0)
  logic        item_aad;  // kind: AAD block
  logic        item_text;  // kind: text block
  logic        item_len;  // kind: length block
  logic        item_tag;  // kind: expected tag
  logic        item_end;  // kind: job without crypto work
  logic        item_cmac;  // kind: AES-CMAC block
  logic [ 4:0] item_nbytes;  // bytes of the block, 1..16
  logic        item_hash_first;
  logic        item_job_last;
  logic [ 7:0] item_status;
  logic [31:0] item_ctr_low;  // low word of the AES counter beside the item
  // GHASH, look-aside stream and lent IV-hash slots
  logic        gh_la_first_take;  // first block of a look-aside hash taken
  logic        gh_la_hash_out;  // a look-aside hash leaves
  logic        gh_la_issue_wait;  // a look-aside block is ready to issue
  logic        gh_la_blk_wait;  // a look-aside block offered and not taken
  logic        gh_iv_take;  // a lent IV-hash slot is taken by the multiplier
  // context store
  logic        hpow_start;  // the H-power unit starts an install's powers
  logic        hpow_done;  // ... and has them
  logic [ 7:0] op_ctx;  // context of the key-load operation in progress
  logic        op_ctx_jobs;  // formatter jobs that read that context are in flight
  logic        ctx_req_valid;  // formatter context read offered
  logic [ 7:0] ctx_req_ctx;
  logic        kl_req_wait;  // key-load request offered and not taken

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input item_take, item_j0, item_aad, item_text, item_len, item_tag, item_end, item_cmac;
    input item_nbytes, item_hash_first, item_job_last, item_status, item_ctr_low;
    input gh_la_first_take, gh_la_hash_out, gh_la_issue_wait, gh_la_blk_wait, gh_iv_take;
    input hpow_start, hpow_done, op_ctx, op_ctx_jobs, ctx_req_valid, ctx_req_ctx, kl_req_wait;
  endclocking

endinterface : jice_cov_probe_if
