// Source agent of the inline ingress (AXI4-Stream, a MAC receive path): drives the frames queued
// by send() in order, one beat per cycle, with random idle cycles between frames (gap_pct: the
// chance of a gap before a frame, up to gap_max cycles, besides the frame's own gap_before)
// and, for a frame with gaps_inside, random idle cycles between its beats (inner_gap_pct per
// beat, up to inner_gap_max). The sideband word rides on tuser of the first beat; the other
// beats carry random tuser, as the port must ignore it. Every beat records the cycle it was
// taken. abort() drops the frame in progress and the queue (reset under traffic).
class jice_axis_src_agent;

  virtual jice_axis_src_if #(SpecDataWidth, SidebandWidth) vif;

  int unsigned gap_pct = 0;
  int unsigned gap_max = 8;
  int unsigned inner_gap_pct = 20;
  int unsigned inner_gap_max = 4;
  int unsigned timeout = 50000;  // cycles a beat may wait for tready before the test fails

  jice_inl_frame queue[$];
  jice_inl_frame current;
  bit abort_req;
  longint unsigned frames_sent;
  longint unsigned beats_sent;
  longint unsigned last_beat_cycle;  // last beat of the previous frame
  int last_ctx;  // context of the previous frame, -1 after an abort

  function new(virtual jice_axis_src_if #(SpecDataWidth, SidebandWidth) vif);
    this.vif        = vif;
    abort_req       = 1'b0;
    frames_sent     = 0;
    beats_sent      = 0;
    last_beat_cycle = 0;
    last_ctx        = -1;
  endfunction

  function void send(jice_inl_frame f);
    queue.push_back(f);
  endfunction

  // Frames queued or on the port
  function int unsigned pending();
    return queue.size() + ((current != null) ? 1 : 0);
  endfunction

  function void abort();
    abort_req = 1'b1;
  endfunction

  task idle_beat();
    vif.src_cb.tvalid <= 1'b0;
    vif.src_cb.tdata  <= {SpecDataWidth / 32{$urandom()}};
    vif.src_cb.tkeep  <= StrbWidth'($urandom());
    vif.src_cb.tlast  <= 1'($urandom());
    vif.src_cb.tuser  <= {$urandom(), $urandom(), $urandom()};
  endtask

  // Each pass starts right after a clock edge: a frame's first beat follows the last beat of the
  // frame before it in the next cycle unless a gap is drawn
  task run();
    idle_beat();
    fork
      forever begin
        if (abort_req) begin
          queue.delete();
          current   = null;
          abort_req = 1'b0;
          last_ctx  = -1;
          idle_beat();
          @(vif.src_cb);
        end else if (queue.size() != 0 && vif.src_cb.rst_n) begin
          drive(queue.pop_front());
        end else begin
          idle_beat();
          @(vif.src_cb);
        end
      end
    join_none
  endtask

  // Idle cycles; returns 1 when an abort came meanwhile
  task wait_idle(int unsigned n, output bit aborted);
    aborted = 1'b0;
    for (int unsigned i = 0; i < n; i++) begin
      idle_beat();
      @(vif.src_cb);
      if (abort_req) begin
        aborted = 1'b1;
        return;
      end
    end
  endtask

  task drive(jice_inl_frame f);
    int unsigned nbeats;
    int unsigned gap;
    bit          aborted;
    current = f;
    gap     = f.gap_before;
    if (gap_pct != 0 && $urandom_range(99) < gap_pct) gap += $urandom_range(gap_max, 1);
    wait_idle(gap, aborted);
    if (aborted) return;
    nbeats = jice_inl_frame::beats_of(f.ingress.size());
    for (int unsigned b = 0; b < nbeats; b++) begin
      bit [SpecDataWidth-1:0] data;
      bit [StrbWidth-1:0]     keep;
      bit [SidebandWidth-1:0] tuser;
      int unsigned            waited;
      if (b != 0 && f.gaps_inside && $urandom_range(99) < inner_gap_pct) begin
        int unsigned n;
        n = $urandom_range(inner_gap_max, 1);
        f.src_gaps += n;
        wait_idle(n, aborted);
        if (aborted) return;
      end
      data = {SpecDataWidth / 32{$urandom()}};
      keep = '0;
      for (int unsigned i = 0; i < StrbWidth; i++) begin
        if (b * StrbWidth + i < f.ingress.size()) begin
          data[8*i+:8] = f.ingress[b*StrbWidth+i];
          keep[i]      = 1'b1;
        end
      end
      if (f.ingress.size() == 0) keep = 1;  // a frame has at least one byte
      foreach (f.keep_holes[h]) begin
        if (f.keep_holes[h] / StrbWidth == b) keep[f.keep_holes[h]%StrbWidth] = 1'b0;
      end
      vif.src_cb.tvalid <= 1'b1;
      vif.src_cb.tdata  <= data;
      vif.src_cb.tkeep  <= keep;
      vif.src_cb.tlast  <= (b == nbeats - 1);
      // tuser: the sideband on the first beat, RX_ERR in bit SbRxErrBit of the last beat (on a
      // one-beat frame the sideband's reserved bit 0), random elsewhere
      tuser = (b == 0) ? SidebandWidth'(f.sideband()) : {$urandom(), $urandom(), $urandom()};
      if (b == nbeats - 1) tuser[jice_ref_spec::SbRxErrBit] = f.rx_err;
      vif.src_cb.tuser <= tuser;
      waited = 0;
      do begin
        @(vif.src_cb);
        if (abort_req) return;
        if (++waited == timeout) begin
          // a hang of the port: nothing after it can be checked, so the test ends here
          jice_env_report::error(
            $sformatf("inline ingress: %s beat %0d not taken in %0d cycles", f.sprint(), b, timeout
            ));
          $display("TEST FAILED: the inline ingress hangs");
          $fatal(1, "inline ingress hang");
        end
      end while (!vif.src_cb.tready);
      if (b != 0) f.in_stalls += waited - 1;
      if (waited - 1 > f.max_stall) f.max_stall = waited - 1;
      if (b == 0) begin
        f.in_first      = vif.src_cb.cycle;
        f.in_first_wait = waited - 1;
        f.back_to_back = (last_ctx == int'(f.sb.ctx)) && (frames_sent != 0) &&
                         (f.in_first == last_beat_cycle + 1);
      end
      f.in_last = vif.src_cb.cycle;
      f.in_beats++;
      beats_sent++;
    end
    last_beat_cycle = f.in_last;
    last_ctx        = int'(f.sb.ctx);
    frames_sent++;
    current = null;
  endtask

endclass : jice_axis_src_agent
