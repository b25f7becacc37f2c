// Sink agent of the inline egress (AXI4-Stream, a MAC transmit path): drives tready at random
// (ready_pct percent of the cycles) with occasional long stalls (a stall of long_min..long_max
// cycles starts in a cycle with probability long_per_mille / 1000), and monitors the beats.
// Each frame (up to its tlast) becomes a jice_inl_egress_t record with its bytes (the beats'
// tkeep bytes, none for the null beat), the tuser of its last beat, the cycle of every beat and
// the pauses (cycles inside the frame in which tready was high but no beat was offered, for the
// continuity check); the record goes to the inline scoreboard. flush()
// drops a partial frame (reset under traffic). One thread drives and monitors, so the ready
// value of every sampled cycle is known.
class jice_axis_snk_agent;

  virtual jice_axis_snk_if #(SpecDataWidth, EgressStatusWidth) vif;
  jice_inl_scoreboard sb;

  int unsigned ready_pct = 100;
  int unsigned long_per_mille = 0;
  int unsigned long_min = 200;
  int unsigned long_max = 3000;

  bit flush_req;
  longint unsigned beats;
  longint unsigned frames;
  longint unsigned stall_cycles;  // cycles with tready low
  longint unsigned long_stalls;
  int unsigned stall_left;
  jice_inl_egress_t cur;
  bit in_frame;

  function new(virtual jice_axis_snk_if #(SpecDataWidth, EgressStatusWidth) vif,
               jice_inl_scoreboard sb);
    this.vif     = vif;
    this.sb      = sb;
    flush_req    = 1'b0;
    beats        = 0;
    frames       = 0;
    stall_cycles = 0;
    long_stalls  = 0;
    stall_left   = 0;
    in_frame     = 1'b0;
  endfunction

  // Ready always (performance measurements)
  function void set_ready_always();
    ready_pct      = 100;
    long_per_mille = 0;
    stall_left     = 0;
  endfunction

  function void set_backpressure(int unsigned pct, int unsigned long_pm = 0);
    ready_pct      = pct;
    long_per_mille = long_pm;
  endfunction

  function void flush();
    flush_req = 1'b1;
  endfunction

  function bit draw_ready();
    if (stall_left != 0) begin
      stall_left--;
      return 1'b0;
    end
    if (long_per_mille != 0 && $urandom_range(999) < long_per_mille) begin
      stall_left = $urandom_range(long_max, long_min);
      long_stalls++;
      return 1'b0;
    end
    return $urandom_range(99) < ready_pct;
  endfunction

  function void new_frame();
    cur.bytes.delete();
    cur.beat_cycle.delete();
    cur.tuser     = '0;
    cur.pauses    = 0;
    cur.null_beat = 1'b0;
    in_frame      = 1'b0;
  endfunction

  task run();
    new_frame();
    vif.snk_cb.tready <= 1'b0;
    fork
      begin
        bit rdy;
        rdy = 1'b0;
        forever begin
          @(vif.snk_cb);
          if (flush_req || !vif.snk_cb.rst_n) begin
            if (flush_req && in_frame) begin
              jice_env_report::debug(
                $sformatf("inline egress: partial frame of %0d bytes dropped", cur.bytes.size()));
            end
            if (flush_req || in_frame) new_frame();
            flush_req = 1'b0;
          end else begin
            monitor(rdy);
          end
          if (!rdy) stall_cycles++;
          rdy = draw_ready();
          vif.snk_cb.tready <= rdy;
        end
      end
    join_none
  endtask

  // One sampled cycle; rdy is the ready value the port saw in it
  function void monitor(bit rdy);
    bit [SpecDataWidth-1:0] data;
    bit [StrbWidth-1:0]     keep;
    if (!vif.snk_cb.tvalid) begin
      if (rdy && in_frame) cur.pauses++;
      return;
    end
    if (!rdy) return;
    data = vif.snk_cb.tdata;
    keep = vif.snk_cb.tkeep;
    in_frame = 1'b1;
    cur.beat_cycle.push_back(vif.snk_cb.cycle);
    for (int unsigned i = 0; i < StrbWidth; i++) begin
      if (keep[i]) cur.bytes.push_back(data[8*i+:8]);
    end
    if (keep == '0) cur.null_beat = 1'b1;
    beats++;
    if (vif.snk_cb.tlast) begin
      cur.tuser = vif.snk_cb.tuser;
      frames++;
      sb.egress(cur);
      new_frame();
    end
  endfunction

endclass : jice_axis_snk_agent
