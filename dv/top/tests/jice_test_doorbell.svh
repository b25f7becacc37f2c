// top_doorbell: a doorbell that reuses a slot whose completion software took by PHASE before the
// record's write response (programming model, "Rings and doorbells" and "Completion record").
// Queue 0 has a ring of 4 and every write response comes b_lat (150) core cycles after the
// burst's data. Four 64-byte encryption jobs are posted with PROD = 4. In the core cycle in which
// the record of index 0 shows its PHASE (its B response still outstanding), software takes it,
// writes descriptor 4 into slot 0 and writes PROD = 5. Checks: the Q_PROD write ends without
// PSLVERR, Q_PROD reads 5, all five jobs complete and match the model; the record of index 0 had
// no B response when it was taken (else the case was not exercised).
class jice_test_doorbell extends jice_test_base;

  int unsigned b_lat;

  function new(jice_env env);
    super.new("top_doorbell", env);
    max_cycles = 400_000;
    b_lat      = 150;
  endfunction

  virtual task body();
    jice_job         j;
    jice_ref_bytes_t rec;
    longint unsigned slot0;
    bit              seen;
    bit              b_back;
    bit [31:0]       v;
    longint unsigned seen_cycle;
    void'($value$plusargs("b_lat=%d", b_lat));
    bring_up(1, 2);
    env.install(8'd0, KEY_128, jice_env::rand_key(KEY_128));
    env.slv.b_lat_min = b_lat;
    env.slv.b_lat_max = b_lat;
    for (int unsigned i = 0; i < 4; i++) begin
      j = new_job(0, 8'd0, 1'b0, 12, 0, 64);
      j.expect_status(ST_OK);
      j.build(env.mem, env.alloc);
      env.sw.post(j);
    end
    env.sw.doorbell(0);
    slot0 = env.sw.qs[0].cbase;
    // the core cycle in which the record of index 0 shows its PHASE
    seen  = 1'b0;
    for (int unsigned c = 0; c < 20_000 && !seen; c++) begin
      @(env.slv.vif.slv_cb);
      rec  = env.mem.read_bytes(slot0, CplBytes);
      seen = !jice_scoreboard::is_stale_phase(rec, env.sw.phase_of(0, 16'd0));
    end
    seen_cycle = env.slv.now;
    if (!seen) begin
      jice_env_report::error("the record of index 0 never showed its PHASE");
      return;
    end
    b_back = 1'b0;
    foreach (env.slv.wr_log[k]) begin
      if (env.slv.wr_log[k].addr == slot0 && env.slv.wr_log[k].b_done) b_back = 1'b1;
    end
    if (b_back) begin
      jice_env_report::error("the record of index 0 had its B response when it was taken");
    end
    // take record 0 by its PHASE, post descriptor 4 into slot 0, ring PROD = 5
    env.sb.check(0, 16'd0, rec);
    env.sw.qs[0].cpl_seen++;
    j = new_job(0, 8'd0, 1'b0, 12, 0, 64);
    j.expect_status(ST_OK);
    j.build(env.mem, env.alloc);
    env.sw.post(j);
    env.apb.write(env.sw.qreg(0, jice_sw::QProd), 32'd5);
    env.sw.qs[0].rung = 16'd5;
    jice_env_report::info(
      $sformatf(
      "PROD = 5 written %0d core cycles after record 0 showed PHASE", env.slv.now - seen_cycle));
    env.apb.read(env.sw.qreg(0, jice_sw::QProd), v);
    if (v[15:0] != 16'd5) begin
      jice_env_report::error($sformatf("Q_PROD reads %0d after the doorbell of PROD = 5", v[15:0]));
    end
    env.sw.wait_all();
  endtask

endclass : jice_test_doorbell
