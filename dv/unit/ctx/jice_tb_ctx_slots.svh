// Stand-ins of the lent slots of the crypto core (doc/ctx.rst, "Interfaces"): the AES slot
// returns E(key, blk) of the reference model aes_latency cycles after its transfer; the GHASH
// raw multiply returns x * h of the reference model mul_latency cycles after its transfer, in
// order, with any number in flight (a pipelined multiplier). Ready is random (ready_pct).
// The results are driven in the cycle they are due; last_result is the cycle of the latest
// result of either slot, max_mul_in_flight the most products seen in flight together.
class jice_tb_ctx_slots;

  typedef struct {
    longint     due;
    bit [127:0] value;
  } result_t;

  virtual jice_tb_ctx_if vif;
  int unsigned           aes_latency           = 56;
  int unsigned           mul_latency           = 6;
  int unsigned           ready_pct             = 100;
  result_t               aes_q            [$];
  result_t               mul_q            [$];
  longint                last_result           = -1;
  int unsigned           mul_in_flight         = 0;
  int unsigned           max_mul_in_flight     = 0;
  longint unsigned       n_aes                 = 0;
  longint unsigned       n_mul                 = 0;

  function new(virtual jice_tb_ctx_if vif_i);
    vif = vif_i;
  endfunction

  function void reset();
    aes_q.delete();
    mul_q.delete();
    mul_in_flight = 0;
  endfunction

  // Rising edge: transfers and results of the cycle that ended
  function void sample (longint t);
    if (vif.aes_res_valid) begin
      void'(aes_q.pop_front());
      last_result = t;
    end
    if (vif.mul_res_valid) begin
      void'(mul_q.pop_front());
      mul_in_flight--;
      last_result = t;
    end
    if (vif.aes_valid && vif.aes_ready) begin
      jice_ref_aes a;
      result_t     r;
      if (vif.aes.blk != '0) begin
        jice_tb_report::fail($sformatf("lent AES slot block %032h, expected 0^128", vif.aes.blk));
      end
      // the lent slot's key size code read with the specification's encoding
      a       = new(jice_ref_aes::key_used(vif.aes.key, key_size_e'(vif.aes.key_size)),
                    key_size_e'(vif.aes.key_size));
      r.due   = t + aes_latency;
      r.value = a.encrypt(vif.aes.blk);
      aes_q.push_back(r);
      n_aes++;
    end
    if (vif.mul_valid && vif.mul_ready) begin
      result_t r;
      if (!vif.mul.raw || vif.mul.first || vif.mul.last) begin
        jice_tb_report::fail("lent multiply slot: raw must be 1, first and last 0");
      end
      r.due   = t + mul_latency;
      r.value = jice_ref_gf128::mul(vif.mul.x, vif.mul.h);
      mul_q.push_back(r);
      n_mul++;
      mul_in_flight++;
      if (mul_in_flight > max_mul_in_flight) max_mul_in_flight = mul_in_flight;
    end
  endfunction

  // Falling edge: ready and the results due in cycle t
  function void drive(longint t);
    vif.aes_ready     <= ($urandom_range(99) < ready_pct);
    vif.mul_ready     <= ($urandom_range(99) < ready_pct);
    vif.aes_res_valid <= (aes_q.size() != 0) && (aes_q[0].due == t);
    vif.aes_res       <= (aes_q.size() != 0) ? aes_q[0].value : '0;
    vif.mul_res_valid <= (mul_q.size() != 0) && (mul_q[0].due == t);
    vif.mul_res       <= (mul_q.size() != 0) ? mul_q[0].value : '0;
  endfunction

endclass : jice_tb_ctx_slots
