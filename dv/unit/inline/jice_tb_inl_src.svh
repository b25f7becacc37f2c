// AXI4-Stream source of the inline port test: sends the queued frames in order, beat by beat
// (tkeep contiguous from bit 0, all ones but on the last beat, the sideband word on the first
// beat and random bits in tuser on the others), with the idle cycles each frame asks for before
// its first beat and between its beats. A beat is held until tready. Records, per frame, the
// cycles of its first and last beat and whether its beats were taken on consecutive cycles.
class jice_tb_inl_src;

  virtual jice_tb_inl_if                 vif;
  jice_tb_inl_frame                      q         [$];
  jice_tb_inl_frame                      cur;
  int unsigned                           pos            = 0;
  int unsigned                           gap_left       = 0;
  bit                                    valid          = 1'b0;
  bit                    [DataWidth-1:0] data;
  bit                    [DataBytes-1:0] keep;
  bit                                    last;
  sb_t                                   user;
  longint unsigned                       prev_cycle     = 0;
  int unsigned                           n_frames       = 0;
  longint unsigned                       n_beats        = 0;

  function new(virtual jice_tb_inl_if vif_i);
    vif = vif_i;
  endfunction

  function void reset();
    q.delete();
    cur   = null;
    valid = 1'b0;
  endfunction

  function bit idle();
    return (cur == null) && (q.size() == 0);
  endfunction

  function void drive();
    if (!valid) begin
      if (cur == null && q.size() != 0) begin
        cur      = q.pop_front();
        pos      = 0;
        gap_left = cur.gap_before;
      end
      if (cur != null) begin
        if (gap_left != 0) begin
          gap_left--;
        end else begin
          int unsigned n;
          n    = cur.ingress.size() - pos;
          n    = (n > DataBytes) ? DataBytes : n;
          data = {DataWidth{1'b0}};
          for (int unsigned i = 0; i < DataBytes; i++) begin
            data[8*i+:8] = (i < n) ? cur.ingress[pos+i] : 8'($urandom());
            keep[i]      = (i < n);
          end
          last  = (pos + n == cur.ingress.size());
          user  = (pos == 0) ? cur.sb : sb_t'({$urandom(), $urandom(), $urandom()});
          // tuser bit 0 of the last beat is the upstream error flag RX_ERR: never set here
          if (last) user[0] = 1'b0;
          valid = 1'b1;
        end
      end
    end
    vif.s_tvalid = valid;
    vif.s_tdata  = valid ? data : {DataWidth{1'b0}};
    vif.s_tkeep  = valid ? keep : '0;
    vif.s_tlast  = valid && last;
    vif.s_tuser  = valid ? user : '0;
  endfunction

  function void sample ();
    longint unsigned now;
    now = jice_tb_inl_util::cycle;
    if (!(valid && vif.s_tready)) return;
    valid = 1'b0;
    n_beats++;
    cur.in_beats++;
    // in_gap_free: the source paused inside the frame by its own choice, not when the port
    // held tready low (a frame the port stalls must still leave without a pause)
    if (pos == 0) begin
      cur.in_first_cycle = now;
      cur.in_gap_free    = 1'b1;
    end
    prev_cycle = now;
    pos += DataBytes;
    if (last) begin
      cur.in_last_cycle = now;
      n_frames++;
      cur = null;
    end else if (jice_tb_inl_util::chance(cur.pct_gap)) begin
      gap_left        = $urandom_range(3, 1);
      cur.in_gap_free = 1'b0;
    end
  endfunction

endclass : jice_tb_inl_src
