// Crypto-core stand-in of the inline port test: takes the port's slots and H powers, checks the
// slot contract of doc/core.rst and doc/inline.rst ("Interfaces") frame by frame (J0 on the
// frame's first hash slot, the received ICV on a validated frame's LEN, no J0 or TAG item), and
// returns the text blocks and one result per frame at fixed latencies: an output block
// oblk_latency cycles after its TEXT item (LA + 1), a result res_latency cycles after the LEN
// item (LA + q + L, doc/core.rst). AES
// and GHASH come from the reference model classes (jice_ref_gcm: the frame's key, H and E(K, J0)).
// Input stalls: random item and H-power ready low, a cap of items in flight per AES latency
// (an iterative AES), and one cycle of ready low for the first item after an idle period (the
// core's clock gate, kept open while the port reports a frame inside). Gap requests (a lent
// GHASH slot of the core waiting, doc/core.rst): raised at random and held 1 to 24 cycles; the
// J0 slots of protected frames that follow a cycle without a slot while one was up are counted.
// The expected J0 and key of every frame with crypto work are queued by the test, in frame
// order.
class jice_tb_inl_core;

  typedef struct {
    longint unsigned due;
    jice_oblk_t      blk;
  } oblk_e_t;

  typedef struct {
    longint unsigned due;
    jice_jres_t      res;
    bit              validate;  // the result of a validated frame
  } res_e_t;

  typedef enum {
    CS_IDLE,  // a frame's first hash slot with J0 expected
    CS_HASH   // AAD, TEXT or LEN expected
  } state_e;

  virtual jice_tb_inl_if vif;
  int unsigned aes_latency;
  int unsigned oblk_latency;
  int unsigned res_latency;
  int unsigned slots = 0;  // items in flight per AES latency, 0: no cap
  int unsigned pct_item_stall = 0;
  int unsigned pct_hpow_stall = 0;
  int unsigned pct_gap_req = 0;  // chance per cycle of a gap request rising
  int unsigned gap_left = 0;  // cycles the gap request stays up
  bit gap_req = 1'b0;
  bit slot_free_q = 1'b0;  // no slot was offered in the last cycle
  int unsigned n_gap_j0 = 0;  // protected J0 slots after a free cycle with a gap request up
  bit gate = 1'b1;  // one cycle of ready low after an idle period
  int unsigned gate_idle = 5;
  longint unsigned accepts[$];
  longint unsigned last_accept = 0;
  oblk_e_t oblk_q[$];
  res_e_t res_q[$];
  longint unsigned last_res_due = 0;
  jice_hpow_t hpow_q[$];
  // expected J0 and key of each frame with crypto work, in order
  bit [127:0] exp_j0[$];
  bit [255:0] exp_key[$];
  key_size_e exp_size[$];
  // current frame
  state_e state = CS_IDLE;
  jice_ref_gcm g;
  bit [255:0] key;
  key_size_e key_size;
  bit [127:0] ctr;
  bit [127:0] y;
  bit [127:0] ekj0;
  bit dir;
  bit hash_seen;
  bit text_seen;
  bit text_last_seen;
  bit aad_short;  // an AAD block shorter than 16 bytes was taken
  bit text_short;
  int unsigned aad_bytes;
  int unsigned text_bytes;
  bit item_ready = 1'b0;
  bit hpow_ready = 1'b0;
  int unsigned n_items = 0;
  int unsigned n_frames = 0;

  function new(virtual jice_tb_inl_if vif_i, int unsigned la);
    vif          = vif_i;
    aes_latency  = la;
    oblk_latency = la + 1;
    res_latency  = la + GhashLanes + GhashMulStages;
  endfunction

  function void reset();
    accepts.delete();
    oblk_q.delete();
    res_q.delete();
    hpow_q.delete();
    exp_j0.delete();
    exp_key.delete();
    exp_size.delete();
    state    = CS_IDLE;
    gap_left = 0;
  endfunction

  function void expect_frame(bit [127:0] j0, bit [255:0] k, key_size_e size);
    exp_j0.push_back(j0);
    exp_key.push_back(jice_ref_aes::key_used(k, size));
    exp_size.push_back(size);
  endfunction

  function void fail(string msg);
    jice_tb_inl_util::fail({"core: ", msg});
  endfunction

  function void drive();
    longint unsigned now;
    now = jice_tb_inl_util::cycle;
    while (accepts.size() != 0 && accepts[0] + aes_latency <= now) void'(accepts.pop_front());
    item_ready = !jice_tb_inl_util::chance(pct_item_stall);
    if (slots != 0 && accepts.size() >= slots) item_ready = 1'b0;
    // the core takes the items of a frame whose first egress beat has left without a stall
    // (premise of the hold, "Egress"): the port's probe names such a frame
    if (vif.probe_started) item_ready = 1'b1;
    if (gate && (now > last_accept + gate_idle) && (accepts.size() == 0)) begin
      // the clock gate is closed: it opens one cycle after an item is offered
      item_ready = 1'b0;
    end
    hpow_ready = !jice_tb_inl_util::chance(pct_hpow_stall);
    if (gap_left != 0) begin
      gap_left--;
    end else if (jice_tb_inl_util::chance(pct_gap_req)) begin
      gap_left = $urandom_range(24, 1);
    end
    gap_req             = (gap_left != 0);
    vif.gap_req         = gap_req;
    vif.item_ready      = item_ready;
    vif.hpow_ready      = hpow_ready;
    vif.oblk_valid      = (oblk_q.size() != 0) && (oblk_q[0].due <= now);
    vif.oblk            = (oblk_q.size() != 0) ? oblk_q[0].blk : '0;
    vif.res_valid       = (res_q.size() != 0) && (res_q[0].due <= now);
    vif.res             = (res_q.size() != 0) ? res_q[0].res : '0;
  endfunction

  function void sample ();
    if (vif.busy) last_accept = jice_tb_inl_util::cycle;
    if (gate && !item_ready && vif.item_valid) begin
      // an offered item wakes the core: the gate is open from the next cycle
      last_accept = jice_tb_inl_util::cycle;
    end
    if (vif.hpow_valid && hpow_ready) hpow_q.push_back(vif.hpow);
    if (vif.item_valid && item_ready && vif.item_j0 && (vif.item.dir == 1'b0) && gap_req &&
        slot_free_q) begin
      n_gap_j0++;
    end
    slot_free_q = !vif.item_valid;
    if (vif.item_valid && item_ready) begin
      accepts.push_back(jice_tb_inl_util::cycle);
      last_accept = jice_tb_inl_util::cycle;
      n_items++;
      on_item(vif.item, vif.item_j0, vif.icv, vif.aes_op);
    end
    if (vif.oblk_valid && vif.oblk_ready) void'(oblk_q.pop_front());
    if (vif.res_valid && vif.res_ready) void'(res_q.pop_front());
  endfunction

  // Block-order mask of the first n bytes
  static function bit [127:0] mask_of(int unsigned n);
    return (n >= 16) ? '1 : ~({128{1'b1}} >> (8 * n));
  endfunction

  function void push_res(jice_jres_t r, longint unsigned d);
    res_e_t e;
    e.due        = (d < last_res_due) ? last_res_due : d;
    e.res        = r;
    e.validate   = dir;
    last_res_due = e.due;
    res_q.push_back(e);
  endfunction

  function void on_item(jice_item_t it, bit j0, bit [127:0] icv, jice_aes_op_t op);
    longint unsigned now;
    jice_jres_t      r;
    now = jice_tb_inl_util::cycle;
    if (it.tag_len != 5'd16) fail($sformatf("item tag_len %0d, expected 16", it.tag_len));
    if (StatusBits'(it.status) != StOk) fail($sformatf("item status %0d", it.status));
    if (j0 != (state == CS_IDLE)) begin
      fail($sformatf(
           "%s slot with J0 %0d, a frame's first slot %0d", it.kind.name(), j0, state == CS_IDLE));
      return;
    end
    if (it.kind != ITEM_AAD && it.kind != ITEM_TEXT && it.kind != ITEM_LEN) begin
      fail($sformatf("%s item on the inline slots (AAD, TEXT and LEN only)", it.kind.name()));
      return;
    end
    if (!(it.kind == ITEM_LEN && it.dir) && icv != '0) fail("ICV on a slot other than LEN");
    if (state == CS_IDLE) begin
      if (it.kind == ITEM_TEXT) begin
        fail("first slot of a frame is TEXT, expected AAD or LEN with J0");
        return;
      end
      if (exp_j0.size() == 0) begin
        fail("J0 of a frame the test did not send with crypto work");
        return;
      end
      if (op.ctr != exp_j0[0]) fail($sformatf("J0 %032h, expected %032h", op.ctr, exp_j0[0]));
      if (jice_ref_aes::key_used(
          op.key, key_size_e'(op.key_size)
        ) != exp_key[0] || KeySizeBits'(op.key_size) != KeySizeBits'(exp_size[0])) begin
        fail("J0 key differs from the frame's context key");
      end
      void'(exp_j0.pop_front());
      void'(exp_key.pop_front());
      void'(exp_size.pop_front());
      // the item's key size code read with the specification's encoding
      key_size       = key_size_e'(op.key_size);
      key            = jice_ref_aes::key_used(op.key, key_size);
      g              = jice_ref_gcm::get(key, key_size);
      ekj0           = g.aes.encrypt(op.ctr);
      ctr            = op.ctr;
      y              = '0;
      dir            = it.dir;
      hash_seen      = 1'b0;
      text_seen      = 1'b0;
      text_last_seen = 1'b0;
      aad_short      = 1'b0;
      text_short     = 1'b0;
      aad_bytes      = 0;
      text_bytes     = 0;
      state          = CS_HASH;
      if (!it.hash_first) fail("J0 on a slot without hash_first");
    end else if (it.kind != ITEM_TEXT && (op.key != '0 || op.key_size != '0 || op.ctr != '0)) begin
      // The AES operand goes only with the slots the core enciphers (inline port specification,
      // "Key material"): J0 and TEXT carry the frame's key, other slots a zero operand
      fail($sformatf("%s item carries an AES operand (key, key size or counter)", it.kind.name()));
    end
    if (it.kind == ITEM_TEXT && (jice_ref_aes::key_used(
        op.key, key_size_e'(op.key_size)
      ) != key || KeySizeBits'(op.key_size) != KeySizeBits'(key_size))) begin
      fail("TEXT item key differs from the frame's J0 key");
    end
    if (it.dir != dir) fail("item dir changed within a frame");
    // hash items
    if (it.hash_first == hash_seen) begin
      fail($sformatf(
           "%s item hash_first %0d, first hash item %0d", it.kind.name(), it.hash_first, !hash_seen
           ));
    end
    if (!hash_seen) begin
      if (hpow_q.size() == 0) begin
        fail("first hash item of a frame before its H powers");
      end else begin
        for (int unsigned i = 0; i < GhashLanes; i++) begin
          if (hpow_q[0][i] != jice_ref_gf128::pow(g.h, i + 1)) begin
            fail($sformatf("H power %0d of the frame is wrong", i + 1));
          end
        end
        void'(hpow_q.pop_front());
      end
    end
    hash_seen = 1'b1;
    case (it.kind)
      ITEM_AAD: begin
        if (text_seen) fail("AAD item after a TEXT item");
        if (aad_short) fail("AAD item after a short AAD block");
        check_block(it);
        if (it.nbytes < 16) aad_short = 1'b1;
        aad_bytes += it.nbytes;
        y = g.gh.mul_h(y ^ it.data);
        if (it.hash_last || it.job_last || it.text_last) fail("AAD item with a last flag");
      end
      ITEM_TEXT: begin
        bit [127:0] ks;
        bit [127:0] outb;
        oblk_e_t    e;
        if (text_last_seen || text_short) fail("TEXT item after the last text block");
        check_block(it);
        ctr = {ctr[127:32], ctr[31:0] + 32'd1};
        if (op.ctr != ctr) fail($sformatf("TEXT counter %032h, expected %032h", op.ctr, ctr));
        ks   = g.aes.encrypt(ctr);
        outb = (it.data ^ ks) & mask_of(it.nbytes);
        y    = g.gh.mul_h(y ^ (dir ? it.data : outb));
        if (it.nbytes < 16) text_short = 1'b1;
        text_seen      = 1'b1;
        text_last_seen = it.text_last;
        text_bytes += it.nbytes;
        e.due        = now + oblk_latency;
        e.blk.data   = jice_tb_inl_util::bswap128(outb);
        e.blk.nbytes = it.nbytes;
        e.blk.last   = it.text_last;
        oblk_q.push_back(e);
        if (it.hash_last || it.job_last) fail("TEXT item with hash_last or job_last");
      end
      ITEM_LEN: begin
        bit [127:0] lb;
        lb = {64'(aad_bytes) * 64'd8, 64'(text_bytes) * 64'd8};
        if (it.data != lb) fail($sformatf("LEN block %032h, expected %032h", it.data, lb));
        if (!it.hash_last) fail("LEN item without hash_last");
        if (!it.job_last) fail("LEN item without job_last");
        if (text_seen && !text_last_seen) fail("last TEXT item without text_last");
        y = g.gh.mul_h(y ^ it.data);
        if (dir) begin
          r         = '0;
          r.status  = jice_status_e'(((ekj0 ^ y) == icv) ? StOk : StAuthFail);
          r.tag_len = 5'd16;
          push_res(r, now + res_latency);
          state = CS_IDLE;
          n_frames++;
        end else begin
          r         = '0;
          r.status  = jice_status_e'(StOk);
          r.tag     = jice_tb_inl_util::bswap128(ekj0 ^ y);
          r.tag_len = 5'd16;
          push_res(r, now + res_latency);
          state = CS_IDLE;
          n_frames++;
        end
      end
      default: begin
        fail($sformatf("%s item inside a frame's hash", it.kind.name()));
      end
    endcase
  endfunction

  function void check_block(jice_item_t it);
    if (it.nbytes == 0 || it.nbytes > 16) fail($sformatf("block nbytes %0d", it.nbytes));
    if ((it.data & ~mask_of(it.nbytes)) != '0) begin
      fail($sformatf("%s block has data past its %0d bytes", it.kind.name(), it.nbytes));
    end
  endfunction

  // Cycle from which the next validated frame's result is offered (the last cycle if none is
  // queued); a result already due is offered now
  function longint unsigned next_validate_due();
    foreach (res_q[i]) begin
      if (res_q[i].validate) return res_q[i].due;
    end
    return '1;
  endfunction

  function bit quiet();
    return (oblk_q.size() == 0) && (res_q.size() == 0) && (state == CS_IDLE);
  endfunction

endclass : jice_tb_inl_core
