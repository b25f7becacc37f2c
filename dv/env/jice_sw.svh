// Software model of the driver (programming model and register map): sets up rings over APB,
// writes descriptors into memory, rings doorbells, waits for completions by polling Q_CPL or on
// the interrupt, reads completion records and hands them to the scoreboard, and clears
// interrupts.
//
// Before a descriptor is posted its completion slot is filled with a stale pattern whose PHASE bit
// is the opposite of the one its record will carry, so that a record the engine never wrote is
// recognised. Completions are found by the PHASE bit of the records (programming model, "Completion
// record"), without a register read; Q_CPL is read only to check that it agrees. Software keeps
// PROD - CPL at or below the ring size. Register offsets and fields are typed in from the register
// map; descriptor and completion sizes are the programming model's (jice_env_spec_pkg), never the
// RTL's.
class jice_sw;

  // Global registers
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegConfig = 12'h008;
  localparam bit [11:0] RegCtrl = 12'h010;
  localparam bit [11:0] RegStatus = 12'h014;
  localparam bit [11:0] RegIrqStatus = 12'h020;
  localparam bit [11:0] RegIrqEnable = 12'h024;
  localparam bit [11:0] RegErrInfo = 12'h030;
  localparam bit [11:0] RegErrIdx = 12'h034;
  // Queue registers, offsets from 0x100 + 0x40 * n
  localparam bit [11:0] QCtrl = 12'h00;
  localparam bit [11:0] QStatus = 12'h04;
  localparam bit [11:0] QRingSize = 12'h08;
  localparam bit [11:0] QDbaseLo = 12'h10;
  localparam bit [11:0] QDbaseHi = 12'h14;
  localparam bit [11:0] QCbaseLo = 12'h18;
  localparam bit [11:0] QCbaseHi = 12'h1c;
  localparam bit [11:0] QProd = 12'h20;
  localparam bit [11:0] QCons = 12'h24;
  localparam bit [11:0] QCpl = 12'h28;

  localparam bit [31:0] IdValue = 32'h4a49_4345;
  localparam bit [31:0] VersionValue = 32'h0001_0000;
  localparam bit [31:0] IrqAll = 32'h0000_03ff;

  typedef struct {
    bit              enabled;
    int unsigned     ring_log2;
    longint unsigned dbase;
    longint unsigned cbase;
    bit [15:0]       prod;      // next index to post
    bit [15:0]       rung;      // last PROD written
    bit [15:0]       cpl_seen;  // completions handed to the scoreboard
    bit [15:0]       cpl_hw;    // the last Q_CPL read (CPL is at least this)
    int unsigned     region;
  } queue_t;

  jice_apb_master apb;
  virtual jice_apb_if vif;
  jice_axi_mem mem;
  jice_mem_alloc alloc;  // rings (an arena of their own)
  jice_scoreboard sb;
  queue_t qs[SpecNumQueues];
  int unsigned poll_gap = 4;  // APB cycles between polls of a queue
  int unsigned poll_cpl_every = 8;  // polls between the Q_CPL cross-checks
  int unsigned polls = 0;
  int unsigned wait_timeout = 20000;  // APB cycles without progress before failing
  bit use_irq = 1'b0;
  bit [31:0] irq_enable;  // value written to IRQ_ENABLE

  function new(jice_apb_master apb, virtual jice_apb_if vif, jice_axi_mem mem, jice_mem_alloc alloc,
               jice_scoreboard sb);
    this.apb   = apb;
    this.vif   = vif;
    this.mem   = mem;
    this.alloc = alloc;
    this.sb    = sb;
    foreach (qs[i]) begin
      qs[i].enabled   = 1'b0;
      qs[i].ring_log2 = 0;
      qs[i].prod      = 0;
      qs[i].rung      = 0;
      qs[i].cpl_seen  = 0;
      qs[i].cpl_hw    = 0;
    end
  endfunction

  static function bit [11:0] qreg(int unsigned q, bit [11:0] off);
    return 12'h100 + 12'(12'h40 * q) + off;
  endfunction

  function int unsigned ring_size(int unsigned q);
    return 1 << qs[q].ring_log2;
  endfunction

  // Free descriptor slots of a queue
  function int unsigned space(int unsigned q);
    return ring_size(q) - int'(16'(qs[q].prod - qs[q].cpl_seen));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------------------------
  // Identification and configuration registers, interrupt enable, engine enable
  task init(bit [31:0] irq_enable = IrqAll);
    bit [31:0] cfgv;
    cfgv = 32'(SpecNumQueues % 16) | (32'(SpecNumContexts - 1) << 4)
         | (32'(SpecGhashLanes) << 12) | (32'(SpecDataWidth == 128) << 16)
         | (32'(SpecAesUnrolled) << 17) | (32'(SpecAesKeySizes) << 18);
    apb.read_check(RegId, IdValue, '1, "ID");
    apb.read_check(RegVersion, VersionValue, '1, "VERSION");
    apb.read_check(RegConfig, cfgv, 32'h001f_ffff, "CONFIG");
    apb.write(RegIrqStatus, IrqAll);
    set_irq_enable(irq_enable);
    apb.write(RegCtrl, 32'h1);
  endtask

  task set_irq_enable(bit [31:0] v);
    apb.write(RegIrqEnable, v);
    irq_enable = v;
  endtask

  // Ring of 2^ring_log2 entries for queue q at fresh addresses, then enable the queue
  task setup_queue(int unsigned q, int unsigned ring_log2, int unsigned weight = 1);
    bit [31:0] v;
    apb.write(qreg(q, QCtrl), 32'h0);
    if (qs[q].enabled) mem.remove_wr_region(qs[q].region);
    qs[q].ring_log2 = ring_log2;
    qs[q].dbase     = alloc.alloc(DescBytes << ring_log2, 4096, 64 * $urandom_range(63));
    qs[q].cbase     = alloc.alloc(CplBytes << ring_log2, 16, 16 * $urandom_range(15));
    qs[q].region    = mem.add_wr_region(qs[q].cbase, CplBytes << ring_log2, "completion ring");
    apb.write(qreg(q, QRingSize), 32'(ring_log2));
    apb.write(qreg(q, QDbaseLo), qs[q].dbase[31:0]);
    apb.write(qreg(q, QDbaseHi), 32'(qs[q].dbase >> 32));
    apb.write(qreg(q, QCbaseLo), qs[q].cbase[31:0]);
    apb.write(qreg(q, QCbaseHi), 32'(qs[q].cbase >> 32));
    apb.read_check(qreg(q, QRingSize), 32'(ring_log2), 32'hf, "Q_RING_SIZE");
    apb.read_check(qreg(q, QDbaseLo), qs[q].dbase[31:0], '1, "Q_DBASE_LO");
    apb.read_check(qreg(q, QCbaseLo), qs[q].cbase[31:0], '1, "Q_CBASE_LO");
    apb.read(qreg(q, QProd), v);
    qs[q].prod = v[15:0];
    qs[q].rung = v[15:0];
    apb.read_check(qreg(q, QCons), 32'(qs[q].prod), 32'hffff, "Q_CONS of an idle queue");
    apb.read_check(qreg(q, QCpl), 32'(qs[q].prod), 32'hffff, "Q_CPL of an idle queue");
    qs[q].cpl_seen = qs[q].prod;
    qs[q].cpl_hw   = qs[q].prod;
    fill_stale(q);
    apb.write(qreg(q, QCtrl), 32'h1 | (32'(weight % 16) << 8));
    qs[q].enabled = 1'b1;
  endtask

  // PHASE of the record of index idx of queue q
  function bit phase_of(int unsigned q, bit [15:0] idx);
    return jice_ref_spec::cpl_phase(idx, qs[q].ring_log2);
  endfunction

  // Every slot of the completion ring of queue q stale for the next index that uses it, from
  // cpl_seen on (set-up, and after the indices were moved)
  function void fill_stale(int unsigned q);
    for (int unsigned k = 0; k < ring_size(q); k++) begin
      bit [15:0]       idx;
      longint unsigned slot;
      idx  = 16'(qs[q].cpl_seen + 16'(k));
      slot = longint'(idx) & ((64'd1 << qs[q].ring_log2) - 1);
      mem.write_bytes(qs[q].cbase + slot * CplBytes, jice_scoreboard::stale_record(phase_of(q, idx)
                      ));
    end
  endfunction

  // Forget the state of every queue (after a reset of the engine)
  function void forget_queues();
    foreach (qs[i]) begin
      if (qs[i].enabled) mem.remove_wr_region(qs[i].region);
      qs[i].enabled = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Posting
  // ---------------------------------------------------------------------------------------------
  // Write the job's descriptor into the next slot of its ring (no doorbell yet)
  task post(jice_job j);
    int unsigned     q;
    longint unsigned slot;
    jice_ref_bytes_t db;
    q = j.q;
    if (!qs[q].enabled) begin
      jice_env_report::error($sformatf("post to queue %0d, which is not set up", q));
      return;
    end
    while (space(
      q
    ) == 0) begin
      jice_env_report::error($sformatf("post to full queue %0d", q));
      return;
    end
    slot        = longint'(qs[q].prod) & ((64'd1 << qs[q].ring_log2) - 1);
    j.idx       = qs[q].prod;
    j.desc_addr = qs[q].dbase + slot * DescBytes;
    j.cpl_addr  = qs[q].cbase + slot * CplBytes;
    j.cpl_phase = phase_of(q, qs[q].prod);
    db          = j.desc.to_bytes();
    mem.write_bytes(j.desc_addr, db);
    mem.write_bytes(j.cpl_addr, jice_scoreboard::stale_record(j.cpl_phase));
    j.apply_err(mem);
    j.post_cycle = sb.slv.now;
    sb.add(j);
    qs[q].prod++;
  endtask

  // The engine refuses a PROD more than the ring size ahead of the completions whose record
  // write has started (programming model, "Rings and doorbells"), which is at least CPL. Records
  // are found by PHASE, which may be before CPL counts them (the record is in memory before its
  // B response); this driver is stricter than the rule: when the new PROD is more than the ring
  // size ahead of the last Q_CPL read, Q_CPL is read again until it is not.
  task doorbell(int unsigned q);
    if (qs[q].rung != qs[q].prod) begin
      int unsigned waited;
      bit [15:0]   size;
      waited = 0;
      size   = 16'(ring_size(q));
      while (16'(qs[q].prod - qs[q].cpl_hw) > size) begin
        bit [31:0] v;
        if (waited != 0) repeat (poll_gap) @(vif.cb);
        apb.read(qreg(q, QCpl), v);
        if (16'(v[15:0] - qs[q].cpl_hw) > 16'(qs[q].rung - qs[q].cpl_hw)) begin
          jice_env_report::error($sformatf(
                                 "queue %0d: Q_CPL %0d outside the last read %0d .. doorbell %0d",
                                 q,
                                 v[15:0],
                                 qs[q].cpl_hw,
                                 qs[q].rung
                                 ));
          return;
        end
        qs[q].cpl_hw = v[15:0];
        waited += poll_gap + 8;
        if (waited > wait_timeout) begin
          jice_env_report::error($sformatf(
                                 "queue %0d: Q_CPL %0d stays more than the ring below PROD %0d",
                                 q,
                                 qs[q].cpl_hw,
                                 qs[q].prod
                                 ));
          return;
        end
      end
      apb.write(qreg(q, QProd), 32'(qs[q].prod));
      qs[q].rung = qs[q].prod;
    end
  endtask

  // Post and ring at once
  task submit(jice_job j);
    post(j);
    doorbell(j.q);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------------------------
  // Hand every new completion record of queue q to the scoreboard, found by its PHASE bit (the
  // records of a queue are written in index order); n is their number. A record is taken only
  // for a descriptor that was rung. Every poll_cpl_every-th poll first reads Q_CPL: the engine
  // advances CPL only after the record write's B response, so every completion it counts has
  // its record in memory, except one whose record write failed (ST_WR_ERR in ERR_INFO; the slot
  // keeps its stale content): such a slot is taken as it is and the scan goes on. Q_CPL never
  // passes the doorbell. A record may be in memory, and found by its PHASE, before its B
  // response has returned and CPL has counted it, so Q_CPL may be behind the records found, by
  // at most the ring size (records written and not yet acknowledged).
  task poll(int unsigned q, output int unsigned n);
    bit [31:0] v;
    bit [15:0] cpl;
    bit        cross_chk;
    bit [15:0] owed;  // completions Q_CPL counted that are not taken yet
    bit [15:0] lo;    // the lowest Q_CPL the records found allow
    n         = 0;
    owed      = '0;
    cross_chk = (polls % poll_cpl_every) == 0;
    polls++;
    if (cross_chk) begin
      apb.read(qreg(q, QCpl), v);
      cpl = v[15:0];
      lo = 16'(qs[q].cpl_seen - 16'(ring_size(q)));
      if (16'(cpl - lo) > 16'(qs[q].rung - lo)) begin
        jice_env_report::error($sformatf(
                               "queue %0d: Q_CPL %0d is outside records %0d - ring .. doorbell %0d",
                               q,
                               cpl,
                               qs[q].cpl_seen,
                               qs[q].rung
                               ));
        cross_chk = 1'b0;
      end else if (16'(cpl - qs[q].cpl_hw) > 16'(qs[q].rung - qs[q].cpl_hw)) begin
        jice_env_report::error($sformatf(
                               "queue %0d: Q_CPL %0d is below the last read %0d (doorbell %0d)",
                               q,
                               cpl,
                               qs[q].cpl_hw,
                               qs[q].rung
                               ));
        cross_chk = 1'b0;
      end else begin
        qs[q].cpl_hw = cpl;
        if (16'(cpl - lo) > 16'(qs[q].cpl_seen - lo)) owed = 16'(cpl - qs[q].cpl_seen);
      end
    end
    while (qs[q].cpl_seen != qs[q].rung) begin
      longint unsigned slot;
      jice_ref_bytes_t rec;
      bit [63:0]       w0;
      slot = longint'(qs[q].cpl_seen) & ((64'd1 << qs[q].ring_log2) - 1);
      rec  = mem.read_bytes(qs[q].cbase + slot * CplBytes, CplBytes);
      for (int unsigned k = 0; k < 8; k++) w0[8*k+:8] = rec[k];
      // a slot without its new PHASE is taken only when Q_CPL counted it (a failed record write)
      if (w0[jice_ref_spec::CplPhaseBit] != phase_of(q, qs[q].cpl_seen) && owed == 0) break;
      if (owed != 0) owed--;
      sb.check(q, qs[q].cpl_seen, rec);
      qs[q].cpl_seen++;
      n++;
    end
  endtask

  // Wait until every posted job of every queue has completed; with use_irq the driver sleeps
  // on the interrupt between polls (the caller enabled the interrupt of its jobs)
  task wait_all();
    int unsigned idle;
    idle = 0;
    foreach (qs[q]) if (qs[q].enabled) doorbell(q);
    while (sb.outstanding() != 0) begin
      int unsigned got;
      got = 0;
      if (use_irq) wait_irq(poll_gap * 50);
      foreach (qs[q]) begin
        if (qs[q].enabled && qs[q].cpl_seen != qs[q].prod) begin
          int unsigned n;
          poll(q, n);
          got += n;
        end
      end
      if (got == 0) begin
        repeat (poll_gap) @(vif.cb);
        idle += poll_gap + 8;
        if (idle > wait_timeout) begin
          jice_env_report::error(
            $sformatf(
            "%0d jobs did not complete within %0d APB cycles", sb.outstanding(), wait_timeout));
          report_queues();
          return;
        end
      end else begin
        idle = 0;
      end
    end
    foreach (qs[q]) if (qs[q].enabled) check_cpl(q);
  endtask

  // Q_CPL reaches the records found within a bounded number of reads
  task check_cpl(int unsigned q);
    bit [31:0] v;
    for (int unsigned i = 0; i < 64; i++) begin
      apb.read(qreg(q, QCpl), v);
      if (v[15:0] == qs[q].cpl_seen) begin
        qs[q].cpl_hw = v[15:0];
        return;
      end
    end
    jice_env_report::error(
      $sformatf(
      "queue %0d: Q_CPL %0d, but %0d records were found by their phase", q, v[15:0], qs[q].cpl_seen
      ));
  endtask

  // Wait for one completion slot of queue q to free up
  task wait_space(int unsigned q);
    int unsigned idle;
    idle = 0;
    while (space(
      q
    ) == 0) begin
      int unsigned n;
      doorbell(q);
      poll(q, n);
      if (n == 0) begin
        repeat (poll_gap) @(vif.cb);
        idle += poll_gap + 8;
        if (idle > wait_timeout) begin
          jice_env_report::error(
            $sformatf("queue %0d: no completion within %0d APB cycles", q, wait_timeout));
          report_queues();
          return;
        end
      end
    end
  endtask

  // Wait for irq_o with a bound; returns at once if it is high
  task wait_irq(int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles && !vif.cb.irq; i++) @(vif.cb);
    if (!vif.cb.irq) begin
      jice_env_report::debug("no interrupt within the bound; polling");
    end
  endtask

  task report_queues();
    foreach (qs[q]) begin
      if (qs[q].enabled) begin
        bit [31:0] cons;
        bit [31:0] cpl;
        bit [31:0] st;
        apb.read(qreg(q, QCons), cons);
        apb.read(qreg(q, QCpl), cpl);
        apb.read(qreg(q, QStatus), st);
        jice_env_report::info($sformatf(
                              "queue %0d: prod %0d cons %0d cpl %0d status %h (seen %0d)",
                              q,
                              qs[q].prod,
                              cons[15:0],
                              cpl[15:0],
                              st,
                              qs[q].cpl_seen
                              ));
      end
    end
  endtask

  // Stop and flush queue q (register map, "Access details"): disable it, flush, wait for
  // Q_STATUS.FLUSHED, then take the records of the jobs the engine had taken; the others must
  // have been dropped without a trace. CONS and CPL must equal PROD. The queue is enabled again.
  task flush_queue(int unsigned q, int unsigned weight = 1);
    flush_start(q);
    flush_finish(q, weight);
  endtask

  // The first half of flush_queue: disable the queue and start its flush
  task flush_start(int unsigned q);
    doorbell(q);
    apb.write(qreg(q, QCtrl), 32'h0);
    apb.write(qreg(q, QCtrl), 32'h2);
  endtask

  // The second half: wait for FLUSHED, take the records, enable the queue again
  task flush_finish(int unsigned q, int unsigned weight = 1);
    bit [31:0]   v;
    int unsigned waited;
    waited = 0;
    do begin
      repeat (poll_gap) @(vif.cb);
      apb.read(qreg(q, QStatus), v);
      waited += poll_gap + 8;
      if (waited > wait_timeout) begin
        jice_env_report::error($sformatf("queue %0d: flush did not finish", q));
        return;
      end
    end while (!v[1]);
    apb.read_check(qreg(q, QCons), 32'(qs[q].prod), 32'hffff, "Q_CONS after a flush");
    apb.read_check(qreg(q, QCpl), 32'(qs[q].prod), 32'hffff, "Q_CPL after a flush");
    qs[q].cpl_hw = qs[q].prod;
    if (v[0]) jice_env_report::error($sformatf("queue %0d: Q_STATUS.BUSY after the flush", q));
    while (qs[q].cpl_seen != qs[q].prod) begin
      longint unsigned slot;
      jice_ref_bytes_t rec;
      bit              stale;
      slot  = longint'(qs[q].cpl_seen) & ((64'd1 << qs[q].ring_log2) - 1);
      rec   = mem.read_bytes(qs[q].cbase + slot * CplBytes, CplBytes);
      stale = jice_scoreboard::is_stale(rec, phase_of(q, qs[q].cpl_seen));
      if (stale) sb.check_dropped(q, sb.pending[q][0]);
      else sb.check(q, qs[q].cpl_seen, rec);
      qs[q].cpl_seen++;
    end
    apb.write(qreg(q, QCtrl), 32'h1 | (32'(weight % 16) << 8));
    apb.read(qreg(q, QStatus), v);
    if (v[1]) jice_env_report::error($sformatf("queue %0d: FLUSHED still set after enable", q));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Interrupts and error capture
  // ---------------------------------------------------------------------------------------------
  // Compare IRQ_STATUS with what the completions so far must have raised, check irq_o against
  // the enabled bits, then clear the bits (W1C) and check that they read back clear.
  task check_irq();
    bit [31:0] v;
    bit [31:0] mask;
    repeat (20) @(vif.cb);  // completion events cross to the APB clock domain
    apb.read(RegIrqStatus, v);
    mask = IrqAll & ~sb.irq_open;
    if ((v & mask) != (sb.exp_irq & mask)) begin
      jice_env_report::error(
        $sformatf(
        "IRQ_STATUS 0x%03h, expected 0x%03h (bits 0x%03h open)", v, sb.exp_irq, sb.irq_open));
    end
    @(vif.cb);
    if (vif.cb.irq != ((v & irq_enable) != 0)) begin
      jice_env_report::error(
        $sformatf(
        "irq_o %0b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", vif.cb.irq, v, irq_enable));
    end
    apb.write(RegIrqStatus, v | sb.exp_irq | sb.irq_open);
    apb.read_check(RegIrqStatus, 32'h0, IrqAll, "IRQ_STATUS after clear");
    repeat (3) @(vif.cb);
    if (vif.cb.irq) jice_env_report::error("irq_o still high after IRQ_STATUS was cleared");
    sb.exp_irq  = '0;
    sb.irq_open = '0;
  endtask

  // ERR_INFO and ERR_IDX after the only error since ERR was cleared
  task check_err_info(jice_status_e st, jice_mal_e det, int unsigned q, bit [15:0] idx);
    bit [31:0] exp;
    exp = (32'd1 << 31) | (32'(q) << 16) | (32'(det) << 8) | 32'(st);
    repeat (20) @(vif.cb);
    apb.read_check(RegErrInfo, exp, 32'h80ff_ffff, "ERR_INFO");
    apb.read_check(RegErrIdx, 32'(idx), 32'hffff, "ERR_IDX");
  endtask

endclass : jice_sw
