// Key-load port driver (core clock domain): one request at a time, then its response.
//
// request() offers the request until KL_REQ_READY, takes the response with random
// backpressure on KL_RSP_READY and checks op, context and status against the expectation.
// The install fields beyond the key take the defaults below unless a test sets them: SCI 0,
// replay window 0, initial PN 0 (counts as 1), a policy that allows everything.
// An install may wait for jobs of its context to drain, so the wait bound is large; a request
// that gets no response within timeout cycles fails.
class jice_kl_driver;

  // Every queue, both directions, look-aside and inline, jobs with text
  localparam jice_policy_t PolicyAll = '{
    queues: 8'hFF,
    gmac_only: 1'b0,
    allow_inline: 1'b1,
    allow_lookaside: 1'b1,
    allow_decrypt: 1'b1,
    allow_encrypt: 1'b1
  };

  virtual jice_kl_if        vif;
  semaphore                 lock;
  int unsigned              timeout       = 100000;
  int unsigned              rsp_ready_pct = 60;
  longint unsigned          requests;
  bit                [63:0] sci           = '0;
  bit                [31:0] replay_window = '0;
  bit                [31:0] next_pn       = '0;
  jice_policy_t             policy        = PolicyAll;

  function new(virtual jice_kl_if vif);
    this.vif  = vif;
    this.lock = new(1);
    requests  = 0;
  endfunction

  task init();
    vif.cb.req_valid    <= 1'b0;
    vif.cb.req_op       <= '0;
    vif.cb.req_ctx      <= '0;
    vif.cb.req_key_size <= '0;
    vif.cb.req_key      <= '0;
    vif.cb.req_sci           <= '0;
    vif.cb.req_replay_window <= '0;
    vif.cb.req_next_pn       <= '0;
    vif.cb.req_policy        <= '0;
    vif.cb.rsp_ready    <= 1'b0;
  endtask

  task request(jice_kl_op_e op, bit [7:0] ctx, bit [1:0] key_size, bit [255:0] key,
               jice_kl_status_e exp_status, output jice_kl_status_e status);
    int unsigned waited;
    bit          rdy;
    lock.get(1);
    @(vif.cb);
    vif.cb.req_valid    <= 1'b1;
    vif.cb.req_op       <= op;
    vif.cb.req_ctx      <= ctx;
    vif.cb.req_key_size <= key_size;
    vif.cb.req_key      <= key;
    vif.cb.req_sci           <= sci;
    vif.cb.req_replay_window <= replay_window;
    vif.cb.req_next_pn       <= next_pn;
    vif.cb.req_policy        <= policy;
    waited = 0;
    do begin
      @(vif.cb);
      if (++waited > timeout) begin
        jice_env_report::error(
          $sformatf("key load %s ctx %0d: request not taken in %0d cycles", op.name(), ctx, timeout
          ));
        break;
      end
    end while (!vif.cb.req_ready);
    vif.cb.req_valid <= 1'b0;
    vif.cb.req_key   <= '0;
    // response
    waited = 0;
    rdy    = 1'b0;
    forever begin
      rdy = ($urandom_range(99) < rsp_ready_pct);
      vif.cb.rsp_ready <= rdy;
      @(vif.cb);
      if (rdy && vif.cb.rsp_valid) break;
      if (++waited > timeout) begin
        jice_env_report::error(
          $sformatf("key load %s ctx %0d: no response in %0d cycles", op.name(), ctx, timeout));
        break;
      end
    end
    vif.cb.rsp_ready <= 1'b0;
    status = jice_kl_status_e'(vif.cb.rsp_status);
    if (vif.cb.rsp_op != op) begin
      jice_env_report::error(
        $sformatf("key load %s ctx %0d: response op %0d", op.name(), ctx, vif.cb.rsp_op));
    end
    if (op != KL_ZERO_ALL && vif.cb.rsp_ctx != ctx) begin
      jice_env_report::error(
        $sformatf("key load %s ctx %0d: response ctx %0d", op.name(), ctx, vif.cb.rsp_ctx));
    end
    if (status != exp_status) begin
      jice_env_report::error($sformatf(
                             "key load %s ctx %0d: status %s, expected %s",
                             op.name(),
                             ctx,
                             status.name(),
                             exp_status.name()
                             ));
    end
    requests++;
    lock.put(1);
  endtask

endclass : jice_kl_driver
