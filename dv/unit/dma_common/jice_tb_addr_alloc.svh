// Address allocator of the testbench: hands out buffers that never overlap, at increasing
// addresses with at least `guard` free bytes between buffers (the guard bytes that a write test
// checks). Placements: any byte offset, aligned, starting at a 4 KiB page, ending at a page end,
// or straddling a page boundary at a random split. jump() moves the cursor up, for example to
// just below a carry of the page number (bit 32 or bit 40 of the address).
class jice_tb_addr_alloc;

  typedef enum int unsigned {
    PLACE_ANY        = 0,
    PLACE_ALIGNED    = 1,
    PLACE_PAGE_START = 2,
    PLACE_PAGE_END   = 3,
    PLACE_STRADDLE   = 4
  } place_e;

  localparam longint unsigned PageBytes = 4096;

  longint unsigned cursor;
  int unsigned     guard   = 32;

  function new(longint unsigned start);
    cursor = start;
  endfunction

  function void jump(longint unsigned a);
    if (a > cursor) cursor = a;
  endfunction

  static function longint unsigned page_up(longint unsigned a);
    return (a + PageBytes - 1) & ~(PageBytes - 1);
  endfunction

  // A buffer of n >= 1 bytes; align (a power of two) applies to PLACE_ALIGNED
  function longint unsigned take(int unsigned n, place_e place, int unsigned align = 1);
    longint unsigned a;
    longint unsigned p;
    a = cursor + 64'(guard) + 64'($urandom_range(64, 0));
    case (place)
      PLACE_ALIGNED:    a = (a + 64'(align) - 1) & ~(64'(align) - 1);
      PLACE_PAGE_START: a = page_up(a);
      PLACE_PAGE_END:   a = page_up(a + 64'(n)) - 64'(n);
      PLACE_STRADDLE: begin
        p = page_up(a + 64'(n));
        a = (n >= 2) ? p - 64'($urandom_range(n - 1, 1)) : p - 1;
      end
      default: ;
    endcase
    cursor = a + 64'(n);
    return a;
  endfunction

  function place_e rand_place();
    int unsigned r;
    r = $urandom_range(99, 0);
    if (r < 55) return PLACE_ANY;
    if (r < 65) return PLACE_ALIGNED;
    if (r < 75) return PLACE_PAGE_START;
    if (r < 85) return PLACE_PAGE_END;
    return PLACE_STRADDLE;
  endfunction

endclass : jice_tb_addr_alloc
