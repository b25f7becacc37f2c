// Key-load port driver (core clock domain).
//
// The request side offers one request at a time until KL_REQ_READY (send(); the lock keeps two
// senders apart, and a caller that must do something in request order while the port is its own
// holds the lock itself and calls send_locked()). The port answers in request order and takes a
// new request only after it has answered the one before, so a request sent while another is
// being served waits in the port, offered. The response side runs on its own: random
// backpressure on KL_RSP_READY, every response paired with the oldest request sent and checked
// for op, context and status against the expectation given with it. Each request gets a ticket;
// wait_rsp() blocks until its response and returns the status. The cycles of the offer, the
// request transfer and the response transfer of every ticket are kept for the tests.
// The install fields beyond the key take the values below unless a test sets them: SCI 0,
// replay window 0, initial PN 0 (counts as 1), a policy that allows everything.
// An install may wait for jobs of its context to drain, so the wait bound is large; a request
// not taken, or a response not given, within timeout cycles fails.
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

  // One request sent, waiting for its response
  typedef struct {
    int unsigned     ticket;
    jice_kl_op_e     op;
    bit [7:0]        ctx;
    jice_kl_status_e exp_status;
  } sent_t;

  virtual jice_kl_if        vif;
  semaphore                 lock;
  int unsigned              timeout                        = 100000;
  int unsigned              rsp_ready_pct                  = 60;
  longint unsigned          requests;
  bit                       xpn                            = 1'b0;
  bit                [63:0] sci                            = '0;
  bit                [31:0] ssci                           = '0;
  bit                [95:0] salt                           = '0;
  bit                [31:0] replay_window                  = '0;
  bit                [63:0] next_pn                        = '0;
  jice_policy_t             policy                         = PolicyAll;

  int unsigned              tickets;
  sent_t                    sent_q                    [$];
  // per ticket: response status and cycles (offered, request taken, response taken)
  jice_kl_status_e          rsp_status[int unsigned];
  longint unsigned          offer_cycle[int unsigned];
  longint unsigned          take_cycle[int unsigned];
  longint unsigned          rsp_cycle[int unsigned];

  function new(virtual jice_kl_if vif);
    this.vif  = vif;
    this.lock = new(1);
    requests  = 0;
    tickets   = 0;
  endfunction

  task init();
    vif.cb.req_valid         <= 1'b0;
    vif.cb.req_op            <= '0;
    vif.cb.req_ctx           <= '0;
    vif.cb.req_key_size      <= '0;
    vif.cb.req_key           <= '0;
    vif.cb.req_sci           <= '0;
    vif.cb.req_replay_window <= '0;
    vif.cb.req_next_pn       <= '0;
    vif.cb.req_policy        <= '0;
    vif.cb.rsp_ready         <= 1'b0;
  endtask

  // Take the responses (once, from the environment's start)
  task run();
    fork
      responses();
    join_none
  endtask

  // Offer a request and return once the port has taken it (the caller holds lock)
  task send_locked(jice_kl_op_e op, bit [7:0] ctx, bit [1:0] key_size, bit [255:0] key,
                   jice_kl_status_e exp_status, output int unsigned ticket);
    int unsigned waited;
    sent_t       s;
    ticket = ++tickets;
    @(vif.cb);
    offer_cycle[ticket] = vif.cb.cycle + 1;
    vif.cb.req_valid         <= 1'b1;
    vif.cb.req_op            <= op;
    vif.cb.req_ctx           <= ctx;
    vif.cb.req_key_size      <= key_size;
    vif.cb.req_key           <= key;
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
    take_cycle[ticket] = vif.cb.cycle;  // the edge that took the request
    vif.cb.req_valid <= 1'b0;
    vif.cb.req_key   <= '0;
    s.ticket     = ticket;
    s.op         = op;
    s.ctx        = ctx;
    s.exp_status = exp_status;
    sent_q.push_back(s);
    requests++;
  endtask

  task send(jice_kl_op_e op, bit [7:0] ctx, bit [1:0] key_size, bit [255:0] key,
            jice_kl_status_e exp_status, output int unsigned ticket);
    lock.get(1);
    send_locked(op, ctx, key_size, key, exp_status, ticket);
    lock.put(1);
  endtask

  // Wait for the response of a ticket
  task wait_rsp(int unsigned ticket, output jice_kl_status_e status);
    longint unsigned waited;
    waited = 0;
    while (!rsp_status.exists(
      ticket
    )) begin
      @(vif.cb);
      if (++waited > 4 * longint'(timeout)) begin
        jice_env_report::error($sformatf("key load ticket %0d: no response", ticket));
        status = KLR_BAD_OP;
        return;
      end
    end
    status = rsp_status[ticket];
  endtask

  // Send and wait for the response
  task request(jice_kl_op_e op, bit [7:0] ctx, bit [1:0] key_size, bit [255:0] key,
               jice_kl_status_e exp_status, output jice_kl_status_e status);
    int unsigned ticket;
    send(op, ctx, key_size, key, exp_status, ticket);
    wait_rsp(ticket, status);
  endtask

  // Response side: random ready; every response belongs to the oldest request sent
  task responses();
    int unsigned waited;
    waited = 0;
    forever begin
      bit rdy;
      rdy = ($urandom_range(99) < rsp_ready_pct);
      vif.cb.rsp_ready <= rdy;
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        // a reset drops the requests in flight
        sent_q.delete();
        waited = 0;
        continue;
      end
      if (rdy && vif.cb.rsp_valid) begin
        waited = 0;
        take_response();
      end else if (sent_q.size() != 0 && ++waited > timeout) begin
        jice_env_report::error($sformatf(
                               "key load %s ctx %0d: no response in %0d cycles",
                               sent_q[0].op.name(),
                               sent_q[0].ctx,
                               timeout
                               ));
        waited = 0;
      end
    end
  endtask

  function void take_response();
    sent_t           s;
    jice_kl_status_e status;
    status = jice_kl_status_e'(vif.cb.rsp_status);
    if (sent_q.size() == 0) begin
      jice_env_report::error(
        $sformatf(
        "key load: response (op %0d ctx %0d) without a request", vif.cb.rsp_op, vif.cb.rsp_ctx));
      return;
    end
    s = sent_q.pop_front();
    rsp_status[s.ticket] = status;
    rsp_cycle[s.ticket]  = vif.cb.cycle;
    if (vif.cb.rsp_op != s.op) begin
      jice_env_report::error(
        $sformatf("key load %s ctx %0d: response op %0d", s.op.name(), s.ctx, vif.cb.rsp_op));
    end
    if (s.op != KL_ZERO_ALL && vif.cb.rsp_ctx != s.ctx) begin
      jice_env_report::error(
        $sformatf("key load %s ctx %0d: response ctx %0d", s.op.name(), s.ctx, vif.cb.rsp_ctx));
    end
    if (status != s.exp_status) begin
      jice_env_report::error($sformatf(
                             "key load %s ctx %0d: status %s, expected %s",
                             s.op.name(),
                             s.ctx,
                             status.name(),
                             s.exp_status.name()
                             ));
    end
  endfunction

endclass : jice_kl_driver
