// top_regs: the register file of jice_top against the register map generated from the register
// source (jice_regmap_pkg, never the RTL package). Every register of the map, global and of
// each built queue:
//   reset values of every field (CONFIG against the specification's configuration), bits
//   outside every field read zero;
//   access types: RW fields read back what was written (all ones, zero, random), WO fields read
//   zero, RO registers refuse writes with PSLVERR and keep their value, W1C bits are not set by
//   a write; values outside a field's legal range refused;
//   PSLVERR on every unmapped word address (including the queues not built), on misaligned
//   addresses of every register and on partial strobes of every writable register, with
//   nothing changed;
//   ring registers refused while their queue is enabled, accepted again once it is disabled;
//   Q_PROD refused beyond the ring size ahead of CPL (the queue-state guards: top_rings);
//   wait states: the accesses the map marks as waiting for the core domain hold PREADY low, the
//   others complete in the first cycle of the access phase;
//   interrupt coalescing (Q_COAL) with look-aside jobs: COUNT, restart by W1C, jobs without the
//   IRQ bit, COUNT 0 and 1, a COUNT lowered while completions are pending, TIMEOUT measured in
//   core cycles, no time-out with TIMEOUT 0, queues independent of each other, irq_o;
//   the inline counters, INL_PN_CTX and BUS_STALE read zero without inline traffic and without a
//   reset of the engine alone.
class jice_test_regs extends jice_test_base;

  localparam realtime ApbPeriod = 10ns;
  localparam int unsigned CdcMargin = 64;  // core cycles for a cause to cross and be read

  jice_regmap_pkg::rm_reg_t   regs                                                        [$];
  jice_regmap_pkg::rm_field_t fields                                                      [$];
  int unsigned                base_cycles;  // APB cycles of an access without wait states

  function new(jice_env env);
    super.new("top_regs", env);
    max_cycles = 3_000_000;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Map helpers
  // ---------------------------------------------------------------------------------------------
  function bit [11:0] addr_of(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    if (!r.in_queue) return r.offset;
    return jice_regmap_pkg::QueueBase + 12'(jice_regmap_pkg::QueueStride * q) + r.offset;
  endfunction

  function string name_of(jice_regmap_pkg::rm_reg_t r, int unsigned q);
    return r.in_queue ? $sformatf("%s[%0d]", r.name, q) : r.name;
  endfunction

  // Bits of a field that exist in this configuration
  function bit [31:0] fmask(jice_regmap_pkg::rm_field_t f);
    bit [63:0] m;
    m = ((64'd1 << f.width) - 1) << f.lsb;
    if (f.per_queue) m = m & (((64'd1 << SpecNumQueues) - 1) << f.lsb);
    return m[31:0];
  endfunction

  function bit [31:0] mask_of(jice_regmap_pkg::rm_reg_t r, jice_regmap_pkg::rm_access_e acc);
    bit [31:0] m;
    m = '0;
    for (int unsigned i = r.first_field; i < r.first_field + r.num_fields; i++) begin
      if (fields[i].access == acc) m |= fmask(fields[i]);
    end
    return m;
  endfunction

  function bit writable(jice_regmap_pkg::rm_reg_t r);
    return (mask_of(r, jice_regmap_pkg::RM_RW) | mask_of(r, jice_regmap_pkg::RM_W1C) |
            mask_of(r, jice_regmap_pkg::RM_WO)) != 0;
  endfunction

  // Value of a field that the build configuration gives (CONFIG), from the specification
  function bit [31:0] config_value(jice_regmap_pkg::rm_field_t f);
    case (f.name)
      "QUEUES": return SpecNumQueues;
      "CONTEXTS": return SpecNumContexts - 1;
      "LANES": return SpecGhashLanes;
      "DATA128": return (SpecDataWidth == 128);
      "UNROLLED": return SpecAesUnrolled;
      "KEYSIZES": return SpecAesKeySizes;
      default: begin
        jice_env_report::error($sformatf(
                               "%s.%s: no reset value and no expected value", f.reg_name, f.name));
        return 0;
      end
    endcase
  endfunction

  function bit [31:0] reset_of(jice_regmap_pkg::rm_reg_t r);
    bit [31:0] v;
    v = '0;
    for (int unsigned i = r.first_field; i < r.first_field + r.num_fields; i++) begin
      jice_regmap_pkg::rm_field_t f;
      f = fields[i];
      if (f.access == jice_regmap_pkg::RM_WO) continue;
      if (f.has_reset) v |= (f.reset << f.lsb) & fmask(f);
      else v |= (config_value(f) << f.lsb) & fmask(f);
    end
    return v;
  endfunction

  // A value for the register's fields: pattern, with each ranged field set to a legal value.
  // Q_PROD of an idle queue at its reset ring size (4 entries, CPL 0) is legal from 0 to 4.
  function bit [31:0] legal(jice_regmap_pkg::rm_reg_t r, bit [31:0] pattern);
    bit [31:0] v;
    if (r.name == "Q_PROD") return 32'(pattern[15:0] % 16'd5);
    v = pattern;
    for (int unsigned i = r.first_field; i < r.first_field + r.num_fields; i++) begin
      jice_regmap_pkg::rm_field_t f;
      f = fields[i];
      if (f.has_range) begin
        v &= ~(32'(((64'd1 << f.width) - 1)) << f.lsb);
        v |= 32'($urandom_range(f.legal_max, f.legal_min)) << f.lsb;
      end
    end
    return v;
  endfunction

  function bit mapped(bit [11:0] a);
    foreach (regs[i]) begin
      if (!regs[i].in_queue && regs[i].offset == a) return 1'b1;
      if (regs[i].in_queue) begin
        for (int unsigned q = 0; q < SpecNumQueues; q++) if (addr_of(regs[i], q) == a) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every register instance: (register index, queue) pairs, global first
  task instances(output int unsigned ri[$], output int unsigned qi[$]);
    ri.delete();
    qi.delete();
    foreach (regs[i]) begin
      if (!regs[i].in_queue) begin
        ri.push_back(i);
        qi.push_back(0);
      end
    end
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      foreach (regs[i]) begin
        if (regs[i].in_queue) begin
          ri.push_back(i);
          qi.push_back(q);
        end
      end
    end
  endtask

  function int unsigned find(string name);
    foreach (regs[i]) if (regs[i].name == name) return i;
    jice_env_report::error($sformatf("register %s is not in the generated map", name));
    return 0;
  endfunction

  task read_expect(bit [11:0] a, bit [31:0] exp, string what);
    bit [31:0] v;
    env.apb.read(a, v);
    if (v != exp) begin
      jice_env_report::error($sformatf("%s (0x%03h): read 0x%08h, expected 0x%08h", what, a, v, exp
                             ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  virtual task body();
    jice_regmap_pkg::jice_regmap(regs, fields);
    jice_env_report::info($sformatf(
                          "register map: %0d registers, %0d fields", regs.size(), fields.size()));
    env.reset();
    map_sanity();
    reset_sweep();
    reset_values();
    wait_states();
    access_types();
    strobes_and_alignment();
    unmapped();
    ring_lock();
    reset_values();  // nothing above may have left a register changed
    coalescing();
    idle_sources();
  endtask

  // The generated map itself: fields inside 32 bits and disjoint, addresses unique and aligned
  task map_sanity();
    foreach (regs[i]) begin
      bit [31:0] used;
      used = '0;
      if (regs[i].offset[1:0] != 0) jice_env_report::error({regs[i].name, ": misaligned"});
      for (
        int unsigned k = regs[i].first_field; k < regs[i].first_field + regs[i].num_fields; k++
      ) begin
        bit [63:0] m;
        m = ((64'd1 << fields[k].width) - 1) << fields[k].lsb;
        if (m[63:32] != 0 || (used & m[31:0]) != 0 || fields[k].reg_name != regs[i].name) begin
          jice_env_report::error(
            $sformatf(
            "%s.%s: field outside the register or overlapping", regs[i].name, fields[k].name));
        end
        used |= m[31:0];
      end
      for (int unsigned k = 0; k < i; k++) begin
        if (regs[k].in_queue == regs[i].in_queue && regs[k].offset == regs[i].offset) begin
          jice_env_report::error({regs[i].name, ": same address as ", regs[k].name});
        end
      end
    end
  endtask

  // STATUS.KEYLOAD_BUSY resets to 1: the context store sweeps every context after reset. It
  // must read 1 or 0 at the first read and clear within the sweep, after which STATUS holds its
  // idle value (reset value with KEYLOAD_BUSY 0) for the rest of this test.
  function bit [31:0] settled(jice_regmap_pkg::rm_reg_t r);
    if (r.name == "STATUS") return reset_of(r) & ~(32'd1 << jice_regmap_pkg::StatusKeyloadBusyLsb);
    return reset_of(r);
  endfunction

  task reset_sweep();
    bit [31:0]       v;
    longint unsigned t0;
    int unsigned     st;
    st = find("STATUS");
    t0 = env.axi_vif.cycle;
    env.apb.read(jice_regmap_pkg::RegStatus, v);
    if ((v | (32'd1 << jice_regmap_pkg::StatusKeyloadBusyLsb)) != reset_of(regs[st])) begin
      jice_env_report::error(
        $sformatf("STATUS after reset: 0x%08h, reset value 0x%08h", v, reset_of(regs[st])));
    end
    while (v != settled(
      regs[st]
    ) && env.axi_vif.cycle < t0 + SpecNumContexts + 4 * CdcMargin) begin
      env.apb.read(jice_regmap_pkg::RegStatus, v);
    end
    if (v != settled(regs[st])) begin
      jice_env_report::error($sformatf("STATUS 0x%08h: the reset sweep did not end", v));
    end
  endtask

  task reset_values();
    int unsigned ri[$];
    int unsigned qi[$];
    jice_env_report::info("reset values");
    instances(ri, qi);
    foreach (ri[k]) begin
      read_expect(addr_of(regs[ri[k]], qi[k]), settled(regs[ri[k]]), {
                  name_of(regs[ri[k]], qi[k]), " reset value"});
    end
  endtask

  // One access, timed in APB cycles
  task timed(bit write, bit [11:0] a, bit [31:0] wdata, bit exp_err, output int unsigned cycles,
             output bit [31:0] rdata);
    realtime t0;
    t0 = $realtime;
    if (write) env.apb.write(a, wdata, exp_err);
    else env.apb.read(a, rdata, exp_err);
    cycles = int'(($realtime - t0) / ApbPeriod);
  endtask

  task wait_states();
    int unsigned ri[$];
    int unsigned qi[$];
    int unsigned n;
    int unsigned wait_min;
    int unsigned wait_max;
    bit [31:0]   v;
    jice_env_report::info("wait states");
    wait_min = '1;
    wait_max = 0;
    timed(1'b0, jice_regmap_pkg::RegId, '0, 1'b0, base_cycles, v);
    instances(ri, qi);
    foreach (ri[k]) begin
      jice_regmap_pkg::rm_reg_t r;
      bit [11:0]                a;
      r = regs[ri[k]];
      if (r.in_queue && qi[k] != 0) continue;
      a = addr_of(r, qi[k]);
      timed(1'b0, a, '0, 1'b0, n, v);
      if (r.wait_read && n < wait_min) wait_min = n;
      if (r.wait_read && n > wait_max) wait_max = n;
      if (r.wait_read ? (n < base_cycles + 2) : (n != base_cycles)) begin
        jice_env_report::error($sformatf(
                               "%s read: %0d APB cycles (no-wait access %0d), map: %s",
                               r.name,
                               n,
                               base_cycles,
                               r.wait_read ? "waits" : "no wait"
                               ));
      end
      // writes of the reset value: harmless for every register (W1C: zero clears nothing)
      if (!writable(r)) begin
        timed(1'b1, a, 32'($urandom()), 1'b1, n, v);
        if (n != base_cycles) begin
          jice_env_report::error($sformatf("%s refused write: %0d APB cycles", r.name, n));
        end
      end else begin
        timed(1'b1, a, (r.name == "IRQ_STATUS") ? 32'h0 : reset_of(r), 1'b0, n, v);
        if (r.wait_write && n < wait_min) wait_min = n;
        if (r.wait_write && n > wait_max) wait_max = n;
        if (r.wait_write ? (n < base_cycles + 2) : (n != base_cycles)) begin
          jice_env_report::error($sformatf(
                                 "%s write: %0d APB cycles (no-wait access %0d), map: %s",
                                 r.name,
                                 n,
                                 base_cycles,
                                 r.wait_write ? "waits" : "no wait"
                                 ));
        end
      end
    end
    // the wait of a core access: APB cycles of PREADY low beyond the access phase's first one
    jice_env_report::info($sformatf(
                          "accesses without wait: %0d APB cycles; waiting accesses: %0d..%0d",
                          base_cycles,
                          wait_min,
                          wait_max
                          ));
  endtask

  task access_types();
    int unsigned ri[$];
    int unsigned qi[$];
    jice_env_report::info("access types");
    instances(ri, qi);
    foreach (ri[k]) begin
      jice_regmap_pkg::rm_reg_t r;
      bit [11:0]                a;
      bit [31:0]                rw;
      bit [31:0]                prev;
      bit [31:0]                pats[$];
      r  = regs[ri[k]];
      a  = addr_of(r, qi[k]);
      rw = mask_of(r, jice_regmap_pkg::RM_RW);
      env.apb.read(a, prev);
      if (!writable(r)) begin
        // read-only: refused, unchanged
        env.apb.write(a, ~prev, 1'b1);
        read_expect(a, prev, {name_of(r, qi[k]), " after a refused write"});
        continue;
      end
      pats = '{32'hffff_ffff, 32'h0, 32'($urandom()), 32'($urandom()), 32'h5555_aaaa};
      foreach (pats[p]) begin
        bit [31:0] v;
        v = legal(r, pats[p]);
        env.apb.write(a, v);
        // RW bits read back, W1C bits are not set by a write, WO bits read zero
        read_expect(a, v & rw, $sformatf("%s after writing 0x%08h", name_of(r, qi[k]), v));
      end
      // Q_PROD beyond the ring (CPL + 4 at the reset ring size) or behind CPL: refused
      if (r.name == "Q_PROD") begin
        env.apb.write(a, 32'h4);
        read_expect(a, 32'h4, {name_of(r, qi[k]), " at the ring size"});
        env.apb.write(a, 32'h5, 1'b1);
        env.apb.write(a, 32'hffff, 1'b1);
        read_expect(a, 32'h4, {name_of(r, qi[k]), " after writes beyond the ring"});
      end
      // values outside a field's legal range
      for (int unsigned i = r.first_field; i < r.first_field + r.num_fields; i++) begin
        if (!fields[i].has_range) continue;
        env.apb.read(a, prev);
        for (int unsigned x = 0; x < (1 << fields[i].width); x++) begin
          if (x >= fields[i].legal_min && x <= fields[i].legal_max) continue;
          env.apb.write(a, (prev & ~fmask(fields[i])) | (32'(x) << fields[i].lsb), 1'b1);
        end
        read_expect(a, prev, {name_of(r, qi[k]), " after illegal values"});
      end
      // back to the reset value
      env.apb.write(a, (r.name == "IRQ_STATUS") ? 32'h0 : reset_of(r));
      read_expect(a, settled(r), {name_of(r, qi[k]), " restored"});
    end
  endtask

  task strobes_and_alignment();
    int unsigned ri[$];
    int unsigned qi[$];
    bit [3:0]    strbs[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'he, 4'h8, 4'h6};
    jice_env_report::info("partial strobes and misaligned addresses");
    instances(ri, qi);
    foreach (ri[k]) begin
      jice_regmap_pkg::rm_reg_t r;
      bit [11:0]                a;
      bit [31:0]                prev;
      bit [31:0]                v;
      r = regs[ri[k]];
      a = addr_of(r, qi[k]);
      env.apb.read(a, prev);
      if (writable(r)) begin
        foreach (strbs[s]) env.apb.write(a, legal(r, ~prev), 1'b1, strbs[s]);
      end
      for (int unsigned m = 1; m < 4; m++) begin
        env.apb.read(a + 12'(m), v, 1'b1);
        env.apb.write(a + 12'(m), legal(r, ~prev), 1'b1);
      end
      read_expect(a, prev, {name_of(r, qi[k]), " after refused partial or misaligned writes"});
    end
  endtask

  task unmapped();
    int unsigned n;
    bit [31:0]   v;
    jice_env_report::info("unmapped addresses");
    n = 0;
    for (int unsigned w = 0; w < 1024; w++) begin
      bit [11:0] a;
      a = 12'(w * 4);
      if (mapped(a)) continue;
      env.apb.read(a, v, 1'b1);
      env.apb.write(a, 32'($urandom()), 1'b1);
      n++;
    end
    jice_env_report::info($sformatf("%0d unmapped word addresses refused", n));
  endtask

  task ring_lock();
    int unsigned qctrl;
    int unsigned qcoal;
    jice_env_report::info("ring registers of an enabled queue");
    qctrl = find("Q_CTRL");
    qcoal = find("Q_COAL");
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      // enabled with PROD = CONS: nothing to fetch
      env.apb.write(addr_of(regs[qctrl], q), 32'h1);
      foreach (regs[i]) begin
        bit [31:0] prev;
        if (!regs[i].in_queue || !regs[i].ring) continue;
        env.apb.read(addr_of(regs[i], q), prev);
        env.apb.write(addr_of(regs[i], q), legal(regs[i], ~prev), 1'b1);
        read_expect(addr_of(regs[i], q), prev, {name_of(regs[i], q), " while enabled"});
      end
      // Q_COAL and the weight may change while the queue runs
      env.apb.write(addr_of(regs[qcoal], q), 32'h1234_5603);
      read_expect(addr_of(regs[qcoal], q), 32'h1234_5603, {name_of(regs[qcoal], q), " enabled"});
      env.apb.write(addr_of(regs[qcoal], q), 32'h0);
      env.apb.write(addr_of(regs[qctrl], q), 32'h0000_0301);
      read_expect(addr_of(regs[qctrl], q), 32'h0000_0301, {name_of(regs[qctrl], q), " weight"});
      env.apb.write(addr_of(regs[qctrl], q), 32'h0);
      // disabled again: accepted
      foreach (regs[i]) begin
        bit [31:0] v;
        if (!regs[i].in_queue || !regs[i].ring) continue;
        v = legal(regs[i], 32'($urandom()));
        env.apb.write(addr_of(regs[i], q), v);
        read_expect(addr_of(regs[i], q), v & mask_of(regs[i], jice_regmap_pkg::RM_RW), {
                    name_of(regs[i], q), " disabled"});
        env.apb.write(addr_of(regs[i], q), reset_of(regs[i]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Interrupt coalescing
  // ---------------------------------------------------------------------------------------------
  function bit [11:0] qaddr(int unsigned q, bit [11:0] offset);
    return jice_regmap_pkg::QueueBase + 12'(jice_regmap_pkg::QueueStride * q) + offset;
  endfunction

  task set_coal(int unsigned q, int unsigned count, int unsigned timeout);
    env.apb.write(qaddr(q, jice_regmap_pkg::RegQCoal),
                  (32'(count) << jice_regmap_pkg::QCoalCountLsb) |
                  (32'(timeout) << jice_regmap_pkg::QCoalTimeoutLsb));
  endtask

  // One job of queue q, run to its completion (polling Q_CPL, no interrupt wait)
  task job(int unsigned q, bit irq);
    jice_job j;
    j     = new_job(q, 8'd0, 1'b0, 12, 16, 48);
    j.irq = irq;
    j.expect_status(ST_OK);
    j.build(env.mem, env.alloc);
    env.sw.submit(j);
    env.sw.wait_all();
  endtask

  // IRQ_STATUS.CPL bits after the causes had time to cross, and irq_o
  task expect_cpl(bit [7:0] exp, string what);
    bit [31:0] v;
    bit [7:0]  got;
    repeat (CdcMargin / 5 + 4) @(env.apb_vif.cb);
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    got = v[jice_regmap_pkg::IrqStatusCplLsb+:8];
    if (got != exp) begin
      jice_env_report::error(
        $sformatf("coalescing, %s: IRQ_STATUS.CPL 0x%02h, expected 0x%02h", what, got, exp));
    end
    @(env.apb_vif.cb);
    if (env.apb_vif.cb.irq != (got != 0)) begin
      jice_env_report::error(
        $sformatf("coalescing, %s: irq_o %0b with CPL 0x%02h", what, env.apb_vif.cb.irq, got));
    end
  endtask

  task clear_cpl(bit [7:0] bits);
    env.apb.write(jice_regmap_pkg::RegIrqStatus, 32'(bits) << jice_regmap_pkg::IrqStatusCplLsb);
  endtask

  task coalescing();
    int unsigned     ql;
    bit [7:0]        b0;
    bit [7:0]        bl;
    longint unsigned t;
    jice_env_report::info("interrupt coalescing");
    ql = SpecNumQueues - 1;
    b0 = 8'h01;
    bl = 8'(1) << ql;
    env.sw.init(32'(b0 | bl) << jice_regmap_pkg::IrqStatusCplLsb);
    env.install(8'd0, KEY_128, jice_env::rand_key(KEY_128));
    env.sw.setup_queue(0, 4);
    if (ql != 0) env.sw.setup_queue(ql, 4);
    env.sw.use_irq = 1'b0;

    // COUNT 3: the third completion that asks for an interrupt raises CPL
    set_coal(0, 3, 0);
    job(0, 1'b1);
    expect_cpl(8'h00, "COUNT 3, one completion");
    job(0, 1'b0);
    expect_cpl(8'h00, "COUNT 3, a completion without IRQ");
    job(0, 1'b1);
    expect_cpl(8'h00, "COUNT 3, two completions");
    job(0, 1'b1);
    expect_cpl(b0, "COUNT 3, three completions");
    clear_cpl(b0);
    expect_cpl(8'h00, "after W1C");
    // a W1C restarts the count: two pending, cleared, then three more are needed
    job(0, 1'b1);
    job(0, 1'b1);
    expect_cpl(8'h00, "COUNT 3, two pending");
    clear_cpl(b0);
    job(0, 1'b1);
    job(0, 1'b1);
    expect_cpl(8'h00, "COUNT 3, two after a W1C restart");
    job(0, 1'b1);
    expect_cpl(b0, "COUNT 3, three after a W1C restart");
    clear_cpl(b0);
    // COUNT 0 and 1: every completion
    for (int unsigned c = 0; c < 2; c++) begin
      set_coal(0, c, 0);
      job(0, 1'b1);
      expect_cpl(b0, $sformatf("COUNT %0d", c));
      clear_cpl(b0);
      job(0, 1'b0);
      expect_cpl(8'h00, $sformatf("COUNT %0d, a completion without IRQ", c));
    end
    // a COUNT lowered below the pending count raises CPL at once
    set_coal(0, 5, 0);
    job(0, 1'b1);
    job(0, 1'b1);
    expect_cpl(8'h00, "COUNT 5, two pending");
    set_coal(0, 2, 0);
    expect_cpl(b0, "COUNT lowered to 2 with two pending");
    clear_cpl(b0);
    // queues count on their own
    if (ql != 0) begin
      set_coal(0, 2, 0);
      set_coal(ql, 2, 0);
      job(0, 1'b1);
      job(ql, 1'b1);
      expect_cpl(8'h00, "COUNT 2 on two queues, one completion each");
      job(0, 1'b1);
      expect_cpl(b0, "COUNT 2 on two queues, two completions on queue 0");
      job(ql, 1'b1);
      expect_cpl(b0 | bl, "COUNT 2 on two queues, two completions each");
      clear_cpl(b0 | bl);
      set_coal(ql, 0, 0);
    end
    // TIMEOUT 0: a pending completion stays pending
    set_coal(0, 255, 0);
    job(0, 1'b1);
    t = env.axi_vif.cycle;
    while (env.axi_vif.cycle < t + 3000) @(env.apb_vif.cb);
    expect_cpl(8'h00, "COUNT 255, TIMEOUT 0, one completion after 3000 cycles");
    clear_cpl(b0);
    // TIMEOUT: CPL rises TIMEOUT core cycles after the completion event
    timeout_case(1500);
    timeout_case(4000);
    set_coal(0, 0, 0);
    env.sw.set_irq_enable('0);
  endtask

  task timeout_case(int unsigned timeout);
    jice_job         j;
    longint unsigned t_post;
    longint unsigned t_done;
    longint unsigned t_prev;
    longint unsigned t_seen;
    bit [31:0]       v;
    int unsigned     n;
    set_coal(0, 200, timeout);
    j     = new_job(0, 8'd0, 1'b0, 12, 16, 48);
    j.irq = 1'b1;
    j.build(env.mem, env.alloc);
    env.sw.submit(j);
    t_post = env.axi_vif.cycle;  // the completion event comes after the doorbell
    do begin
      env.sw.poll(0, n);
    end while (n == 0 && env.axi_vif.cycle < t_post + 100_000);
    t_done = env.axi_vif.cycle;  // the completion event came before Q_CPL showed it
    t_prev = t_done;
    t_seen = 0;
    while (env.axi_vif.cycle < t_done + timeout + 4 * CdcMargin) begin
      longint unsigned t0;
      t0 = env.axi_vif.cycle;
      env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
      if (v[jice_regmap_pkg::IrqStatusCplLsb]) begin
        t_seen = env.axi_vif.cycle;
        break;
      end
      t_prev = t0;
    end
    jice_env_report::info($sformatf(
                          "TIMEOUT %0d: doorbell at %0d, completion seen at %0d, CPL seen at %0d",
                          timeout,
                          t_post,
                          t_done,
                          t_seen
                          ));
    if (t_seen == 0) begin
      jice_env_report::error($sformatf("TIMEOUT %0d: CPL did not rise", timeout));
    end else if (t_seen < t_post + timeout) begin
      jice_env_report::error($sformatf("TIMEOUT %0d: CPL rose before the time-out", timeout));
    end else if (t_prev > t_done + timeout + CdcMargin) begin
      jice_env_report::error($sformatf("TIMEOUT %0d: CPL rose late", timeout));
    end
    clear_cpl(8'h01);
  endtask

  // Sources that this test does not drive: the inline port's counters and PN event (no inline
  // traffic), and responses no burst was waiting for (none without a reset of the engine alone)
  task idle_sources();
    string names[$] = '{
        "INL_PROTECTED",
        "INL_VALIDATED",
        "INL_ICV_FAIL",
        "INL_REPLAY_FAIL",
        "INL_ERR",
        "BUS_STALE",
        "INL_PN_CTX"
    };
    bit [31:0] v;
    jice_env_report::info("inline and stale-response registers");
    foreach (names[i]) read_expect(regs[find(names[i])].offset, 32'h0, names[i]);
    env.apb.read(jice_regmap_pkg::RegIrqStatus, v);
    if (v[jice_regmap_pkg::IrqStatusInlPnLsb] || v[jice_regmap_pkg::IrqStatusStaleLsb]) begin
      jice_env_report::error($sformatf("IRQ_STATUS 0x%03h: INL_PN or STALE set", v));
    end
  endtask

endclass : jice_test_regs
