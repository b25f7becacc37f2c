// Byte-addressed memory for the model and the test environment: 4 KiB pages held in an
// associative array (bytes never written read as fill), little-endian word helpers, and error
// ranges that make a read or a write of any byte inside them fail with SLVERR or DECERR. An
// AXI4 slave answers a whole beat with one response, so a test places error ranges on bus-word
// boundaries when the engine's reads of neighbouring bytes must not fail.
class jice_ref_mem;

  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBytes = 1 << PageBits;

  typedef bit [7:0] page_t[PageBytes];

  typedef struct {
    longint unsigned lo;    // first byte
    longint unsigned hi;    // last byte
    bit [1:0]        resp;  // AXI4 response: SLVERR or DECERR
  } err_range_t;

  page_t            pages[longint unsigned];
  bit         [7:0] fill;
  err_range_t       rd_errs                 [$];
  err_range_t       wr_errs                 [$];

  function new(bit [7:0] fill_i = 8'h00);
    fill = 8'(32'(fill_i) & 32'hff);  // see jice_ref_aes::new on narrow constructor arguments
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] b);
    longint unsigned pg;
    pg = addr >> PageBits;
    if (!pages.exists(pg)) begin
      page_t p;
      foreach (p[i]) p[i] = fill;
      pages[pg] = p;
    end
    pages[pg][addr[PageBits-1:0]] = b;
  endfunction

  function bit [7:0] read_byte(longint unsigned addr);
    longint unsigned pg;
    pg = addr >> PageBits;
    if (!pages.exists(pg)) return fill;
    return pages[pg][addr[PageBits-1:0]];
  endfunction

  // Byte strings go page by page: one look-up per page instead of one per byte
  function void write_bytes(longint unsigned addr, const ref jice_ref_bytes_t b);
    int unsigned     i;
    int unsigned     n;
    longint unsigned a;
    longint unsigned pg;
    page_t           p;
    i = 0;
    while (i < b.size()) begin
      a  = addr + 64'(i);
      pg = a >> PageBits;
      n  = PageBytes - int'(a[PageBits-1:0]);
      if (n > b.size() - i) n = b.size() - i;
      if (pages.exists(pg)) begin
        p = pages[pg];
      end else begin
        foreach (p[k]) p[k] = fill;
      end
      for (int unsigned k = 0; k < n; k++) p[int'(a[PageBits-1:0])+k] = b[i+k];
      pages[pg] = p;
      i += n;
    end
  endfunction

  function jice_ref_bytes_t read_bytes(longint unsigned addr, int unsigned len);
    jice_ref_bytes_t b;
    int unsigned     i;
    int unsigned     n;
    longint unsigned a;
    longint unsigned pg;
    page_t           p;
    i = 0;
    while (i < len) begin
      a  = addr + 64'(i);
      pg = a >> PageBits;
      n  = PageBytes - int'(a[PageBits-1:0]);
      if (n > len - i) n = len - i;
      if (pages.exists(pg)) begin
        p = pages[pg];
        for (int unsigned k = 0; k < n; k++) b.push_back(p[int'(a[PageBits-1:0])+k]);
      end else begin
        for (int unsigned k = 0; k < n; k++) b.push_back(fill);
      end
      i += n;
    end
    return b;
  endfunction

  function void write_u64(longint unsigned addr, bit [63:0] v);
    for (int unsigned i = 0; i < 8; i++) write_byte(addr + 64'(i), v[8*i+:8]);
  endfunction

  function bit [63:0] read_u64(longint unsigned addr);
    bit [63:0] v;
    for (int unsigned i = 0; i < 8; i++) v[8*i+:8] = read_byte(addr + 64'(i));
    return v;
  endfunction

  // Error ranges
  function void add_rd_err(longint unsigned addr, longint unsigned len,
                           bit [1:0] resp = jice_ref_spec::AxiRespSlv);
    err_range_t e;
    e.lo   = addr;
    e.hi   = addr + len - 1;
    e.resp = resp;
    rd_errs.push_back(e);
  endfunction

  function void add_wr_err(longint unsigned addr, longint unsigned len,
                           bit [1:0] resp = jice_ref_spec::AxiRespSlv);
    err_range_t e;
    e.lo   = addr;
    e.hi   = addr + len - 1;
    e.resp = resp;
    wr_errs.push_back(e);
  endfunction

  function void clear_errs();
    rd_errs.delete();
    wr_errs.delete();
  endfunction

  static function bit [1:0] range_resp(const ref err_range_t errs[$], input longint unsigned addr,
                                       longint unsigned len);
    if (len == 0) return jice_ref_spec::AxiRespOkay;
    foreach (errs[i]) begin
      if (addr <= errs[i].hi && addr + len - 1 >= errs[i].lo) return errs[i].resp;
    end
    return jice_ref_spec::AxiRespOkay;
  endfunction

  // Response of a read or write of len bytes at addr: OKAY or the error of a range it touches
  function bit [1:0] rd_resp(longint unsigned addr, longint unsigned len);
    return range_resp(rd_errs, addr, len);
  endfunction

  function bit [1:0] wr_resp(longint unsigned addr, longint unsigned len);
    return range_resp(wr_errs, addr, len);
  endfunction

  function bit rd_err(longint unsigned addr, longint unsigned len);
    return rd_resp(addr, len) != jice_ref_spec::AxiRespOkay;
  endfunction

  function bit wr_err(longint unsigned addr, longint unsigned len);
    return wr_resp(addr, len) != jice_ref_spec::AxiRespOkay;
  endfunction

endclass : jice_ref_mem
