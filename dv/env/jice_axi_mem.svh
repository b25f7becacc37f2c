// Memory behind the AXI4 slave: the byte store and error ranges of the reference model memory
// (so that the model predicts from exactly the bytes and errors the engine sees), plus the
// regions the engine may write.
//
// Error ranges answer at beat granularity: a read beat fails when any byte of the bus word
// touches a read error range, a write beat when any strobed byte touches a write error range;
// with whole_burst set, one failing beat fails every beat of its burst. beat_bytes() lists the
// bus words of a byte range, so that a test can put an error on the first, a middle or the last
// beat of a buffer with a one-byte range inside that beat. Every strobed write byte
// must lie inside a registered write region (output, tag and completion buffers); any other
// write is reported as a stray write.
class jice_axi_mem extends jice_ref_mem;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    string           name;
  } region_t;

  region_t     wr_regions[int unsigned];
  int unsigned next_region;
  int unsigned stray_writes;
  bit          whole_burst;

  function new(bit [7:0] fill_i = 8'h00);
    super.new(fill_i);
    next_region  = 0;
    stray_writes = 0;
    whole_burst  = 1'b0;
  endfunction

  function void fill_range(longint unsigned addr, int unsigned n, bit [7:0] value);
    for (int unsigned i = 0; i < n; i++) write_byte(addr + i, value);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write regions
  // ---------------------------------------------------------------------------------------------
  function int unsigned add_wr_region(longint unsigned lo, int unsigned n, string name);
    region_t r;
    r.lo   = lo;
    r.hi   = lo + n;
    r.name = name;
    wr_regions[next_region] = r;
    return next_region++;
  endfunction

  function void remove_wr_region(int unsigned id);
    wr_regions.delete(id);
  endfunction

  function bit wr_allowed(longint unsigned addr);
    foreach (wr_regions[k]) begin
      if (addr >= wr_regions[k].lo && addr < wr_regions[k].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Error ranges
  // ---------------------------------------------------------------------------------------------
  // Remove the error ranges that start at addr
  function void remove_errs_at(longint unsigned addr);
    err_range_t keep[$];
    foreach (rd_errs[i]) if (rd_errs[i].lo != addr) keep.push_back(rd_errs[i]);
    rd_errs = keep;
    keep.delete();
    foreach (wr_errs[i]) if (wr_errs[i].lo != addr) keep.push_back(wr_errs[i]);
    wr_errs = keep;
  endfunction

  // Bus words (beats) covered by the bytes [lo, lo + n): the address of the first byte of the
  // range inside each word, in address order, appended to bytes
  static function void beat_bytes(longint unsigned lo, int unsigned n,
                                  ref longint unsigned bytes[$]);
    longint unsigned w;
    longint unsigned last;
    if (n == 0) return;
    last = lo + n - 1;
    w    = lo & ~longint'(StrbWidth - 1);
    while (w <= last) begin
      bytes.push_back((w < lo) ? lo : w);
      w += StrbWidth;
    end
  endfunction

  // Response of each beat of a burst; lo/hi give the byte range of each beat ([lo, hi), empty
  // when a write beat has no strobe)
  function void burst_resp(bit write, const ref longint unsigned lo[$],
                           const ref longint unsigned hi[$], ref bit [1:0] resp[$]);
    bit [1:0] worst;
    resp.delete();
    worst = jice_ref_spec::AxiRespOkay;
    foreach (lo[i]) begin
      bit [1:0] r;
      r = write ? wr_resp(lo[i], hi[i] - lo[i]) : rd_resp(lo[i], hi[i] - lo[i]);
      resp.push_back(r);
      if (r != jice_ref_spec::AxiRespOkay && worst == jice_ref_spec::AxiRespOkay) worst = r;
    end
    if (whole_burst && worst != jice_ref_spec::AxiRespOkay) begin
      foreach (resp[i]) resp[i] = worst;
    end
  endfunction

endclass : jice_axi_mem
