// top_reset: reset under traffic. Jobs with long texts run on four queues under backpressure;
// while reads and writes are in flight both resets are asserted. After reset the engine must
// come up clean (identification, idle queues with zero indices, no interrupt) and run new jobs
// correctly.
class jice_test_reset extends jice_test_base;

  function new(jice_env env);
    super.new("top_reset", env);
    max_cycles = 400_000;
  endfunction

  virtual task body();
    bit [31:0] v;
    int unsigned nq;
    nq = (SpecNumQueues < 4) ? SpecNumQueues : 4;
    bring_up(nq, 4);
    env.slv.set_random(40, 70);
    install_keys(4);
    for (int unsigned i = 0; i < 16; i++) begin
      jice_job j;
      j = new_job(i % nq, 8'(i % 4), 1'b0, (i % 3 == 0) ? 12 : 25, 100, 1024 + 256 * i, 16, 1'b0,
                  i % 2 == 1);
      if (i % 4 == 3) make_decrypt(j);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    foreach (env.sw.qs[q]) env.sw.doorbell(q);
    // wait until output is being written, then reset with reads and writes in flight
    for (int unsigned t = 0; t < 200000 && env.slv.wr_bursts < 20; t++) begin
      @(posedge env.rst_vif.clk);
    end
    if (env.slv.wr_bursts < 20) jice_env_report::error("no output written before the reset");
    jice_env_report::info($sformatf(
                          "reset with %0d jobs outstanding, %0d write bursts done",
                          env.sb.outstanding(),
                          env.slv.wr_bursts
                          ));
    env.reset();
    // clean state
    env.apb.read_check(jice_sw::RegIrqStatus, 32'h0, jice_sw::IrqAll, "IRQ_STATUS after reset");
    env.apb.read_check(jice_sw::RegCtrl, 32'h0, 32'h1, "CTRL after reset");
    env.apb.read(jice_sw::qreg(0, jice_sw::QCtrl), v);
    if (v[0]) jice_env_report::error("Q_CTRL.ENABLE set after reset");
    env.apb.read_check(jice_sw::qreg(0, jice_sw::QProd), 32'h0, 32'hffff, "Q_PROD after reset");
    env.apb.read_check(jice_sw::qreg(0, jice_sw::QCpl), 32'h0, 32'hffff, "Q_CPL after reset");
    env.apb.read_check(jice_sw::qreg(0, jice_sw::QRingSize), 32'h2, 32'hf,
                       "Q_RING_SIZE after reset");
    env.apb.read_check(jice_sw::RegErrInfo, 32'h0, '1, "ERR_INFO after reset");
    if (env.apb_vif.irq) jice_env_report::error("irq_o high after reset");
    // bring up again and run clean jobs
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

endclass : jice_test_reset
