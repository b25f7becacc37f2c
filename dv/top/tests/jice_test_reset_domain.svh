// top_reset_domain: reset of one clock domain alone under traffic. Jobs with long texts run on up
// to four queues under backpressure while an APB thread keeps accesses going (reads that cross to
// the core domain, reads and writes served in the APB domain, coalescing writes that cross); with
// reads and writes in flight, rst_ni alone and apb_rst_ni alone are pulsed in turn, three times
// each. The integration specification makes a reset of either input reset the whole block, so after
// each reset the engine must come up clean (idle queues with zero indices, no interrupt, reset
// values in the APB copies) and, reprogrammed, run new jobs correctly. Checks: every APB access
// ends (the APB master fails an access without PREADY in its time-out), an access answered with
// PSLVERR overlapped a reset (none outside one), at least one access met a reset, and
// jice_hs_cdc_chk (bound into every crossing) fails a word delivered twice, out of order or lost;
// the scoreboard checks every job after the reset.
class jice_test_reset_domain extends jice_test_base;

  localparam int unsigned Rounds = 3;  // resets of each input, at random points of the traffic

  int unsigned nq;
  bit          apb_running;
  bit          in_reset;  // from the reset pulse until shortly after its release
  int unsigned refused;  // accesses answered with PSLVERR
  int unsigned refused_out;  // ... outside a reset window
  int unsigned accesses;

  function new(jice_env env);
    super.new("top_reset_domain", env);
    max_cycles = 2_000_000;
  endfunction

  virtual task body();
    nq = (SpecNumQueues < 4) ? SpecNumQueues : 4;
    bring_up(nq, 4);
    env.slv.set_random(40, 70);
    install_keys(4);
    refused     = 0;
    refused_out = 0;
    accesses    = 0;
    in_reset    = 1'b0;
    for (int unsigned r = 0; r < Rounds; r++) begin
      reset_under_traffic(1'b1, $sformatf("rst_ni alone (%0d)", r));
      reset_under_traffic(1'b0, $sformatf("apb_rst_ni alone (%0d)", r));
    end
    if (refused_out != 0) begin
      jice_env_report::error($sformatf(
                             "%s: %0d APB accesses refused outside a reset", name, refused_out));
    end
    if (refused == 0) jice_env_report::error({name, ": no APB access met a reset"});
    jice_env_report::info(
      $sformatf("%s: %0d APB accesses, %0d refused during a reset", name, accesses, refused));
  endtask

  task reset_under_traffic(bit core, string what);
    longint unsigned w_start;
    longint unsigned w_target;
    for (int unsigned i = 0; i < 12; i++) begin
      jice_job j;
      j = new_job(i % nq, 8'(i % 4), 1'b0, (i % 3 == 0) ? 12 : 25, 100, 1024 + 256 * i, 16, 1'b0,
                  i % 2 == 1);
      if (i % 4 == 3) make_decrypt(j);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
    w_start  = env.slv.wr_bursts;
    w_target = w_start + 10 + $urandom_range(20);
    for (int unsigned t = 0; t < 200000 && env.slv.wr_bursts < w_target; t++) begin
      @(posedge env.rst_vif.clk);
    end
    if (env.slv.wr_bursts < w_target) begin
      jice_env_report::error({name, ": no output before the reset"});
    end
    apb_running = 1'b1;
    fork
      apb_traffic();
      begin
        repeat (4 + $urandom_range(7)) @(posedge env.rst_vif.apb_clk);
        jice_env_report::info(
          $sformatf("%s: %s with %0d jobs outstanding", name, what, env.sb.outstanding()));
        reset_one(core);
        repeat (20) @(posedge env.rst_vif.apb_clk);
        apb_running = 1'b0;
      end
    join
    check_clean(what);
    // reprogram and run clean jobs
    env.sw.init('0);
    for (int unsigned q = 0; q < nq; q++) env.sw.setup_queue(q, 4, 1);
    install_keys(4);
    for (int unsigned i = 0; i < 8; i++) begin
      jice_job j;
      j = new_job(i % nq, 8'(i % 4), 1'b0, 12, 48, 300 + 17 * i, 16, 1'b0, i % 2 == 0);
      if (i % 2 == 1) make_decrypt(j);
      j.expect_status(ST_OK);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sw.wait_all();
  endtask

  // One reset input pulsed, the other held high; the environment forgets what was in flight as
  // for a reset of both (jice_env::reset)
  task reset_one(bit core);
    in_reset = 1'b1;
    if (core) env.rst_vif.rst_n = 1'b0;
    else env.rst_vif.apb_rst_n = 1'b0;
    env.src.abort();
    env.snk.flush();
    repeat (8) @(posedge env.rst_vif.apb_clk);
    env.jobs_declared_dropped += env.sb.outstanding();
    env.sb.drop_all();
    env.inl_sb.drop_all();
    env.inl_model.reset();
    env.sw.forget_queues();
    env.slv.clear_log();
    env.ctxs.zero_all();
    @(posedge env.rst_vif.clk);
    if (core) env.rst_vif.rst_n = 1'b1;
    else env.rst_vif.apb_rst_n = 1'b1;
    // the release reaches the APB domain two APB cycles later, the first access one more
    repeat (4) @(posedge env.rst_vif.apb_clk);
    in_reset = 1'b0;
  endtask

  // APB accesses back to back: a read crossing to the core domain (Q_CPL), a read and a write
  // in the APB domain (IRQ_ENABLE), a write crossing to the core domain (Q_COAL). The writes
  // carry nonzero values until the reset comes and stop then, so that the reset values read
  // afterwards show that both domains were reset. PSLVERR is legal only during a reset window;
  // every access must end (time-out of the APB master).
  task apb_traffic();
    bit [31:0]   v;
    bit          err;
    bit          seen_reset;
    int unsigned k;
    k          = 0;
    seen_reset = 1'b0;
    while (apb_running) begin
      bit        overlap;
      bit [11:0] addr;
      bit        wr;
      bit [31:0] wdata;
      seen_reset |= in_reset;
      wr    = 1'b0;
      wdata = 32'h0;
      case (k % 4)
        0: addr = jice_sw::qreg(0, jice_sw::QCpl);
        1: addr = jice_sw::RegIrqEnable;
        2: begin
          addr  = jice_sw::RegIrqEnable;
          wr    = !seen_reset;
          wdata = 32'($urandom_range(jice_sw::IrqAll, 1));
        end
        default: begin
          addr  = jice_sw::qreg(0, jice_regmap_pkg::RegQCoal);
          wr    = !seen_reset;
          wdata = 32'h0000_0100 | 32'($urandom_range(255, 1));
        end
      endcase
      overlap = in_reset;
      env.apb.xfer(wr, addr, wdata, 4'hf, v, err);
      overlap |= in_reset;
      accesses++;
      if (err) begin
        refused++;
        if (!overlap) refused_out++;
      end
      k++;
    end
  endtask

  task check_clean(string what);
    bit [31:0] v;
    env.apb.read_check(jice_sw::RegIrqStatus, 32'h0, jice_sw::IrqAll, {what, ": IRQ_STATUS"});
    env.apb.read_check(jice_sw::RegCtrl, 32'h0, 32'h1, {what, ": CTRL"});
    env.apb.read_check(jice_sw::RegIrqEnable, 32'h0, '1, {what, ": IRQ_ENABLE"});
    for (int unsigned q = 0; q < nq; q++) begin
      env.apb.read(jice_sw::qreg(q, jice_sw::QCtrl), v);
      if (v[0]) jice_env_report::error($sformatf("%s: Q_CTRL.ENABLE of queue %0d set", what, q));
      env.apb.read_check(jice_sw::qreg(q, jice_sw::QProd), 32'h0, 32'hffff, {what, ": Q_PROD"});
      env.apb.read_check(jice_sw::qreg(q, jice_sw::QCons), 32'h0, 32'hffff, {what, ": Q_CONS"});
      env.apb.read_check(jice_sw::qreg(q, jice_sw::QCpl), 32'h0, 32'hffff, {what, ": Q_CPL"});
      env.apb.read_check(jice_sw::qreg(q, jice_sw::QRingSize), 32'h2, 32'hf, {what, ": Q_RING_SIZE"
                         });
      env.apb.read_check(jice_sw::qreg(q, jice_regmap_pkg::RegQCoal), 32'h0, '1, {what, ": Q_COAL"
                         });
    end
    env.apb.read_check(jice_sw::RegErrInfo, 32'h0, '1, {what, ": ERR_INFO"});
    if (env.apb_vif.irq) jice_env_report::error({what, ": irq_o high after the reset"});
  endtask

endclass : jice_test_reset_domain
