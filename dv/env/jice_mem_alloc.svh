// Buffer allocator of the testbench memory, with guard bytes on both sides of every buffer.
//
// Buffers are taken in address order from an arena that wraps around; the arena is large
// against the buffers of the jobs in flight, so a live buffer is never handed out again. Each
// buffer gets GuardBytes before and after it, filled with a pattern of their address; the
// scoreboard checks that the engine left them unchanged. A buffer may be given an alignment and
// a byte offset from it, so tests place buffers at any alignment and across 4 KiB pages.
class jice_mem_alloc;

  localparam int unsigned GuardBytes = 32;

  jice_axi_mem     mem;
  longint unsigned base;
  longint unsigned size;
  longint unsigned next;

  function new(jice_axi_mem mem, longint unsigned base, longint unsigned size);
    this.mem  = mem;
    this.base = base;
    this.size = size;
    this.next = base;
  endfunction

  static function bit [7:0] guard_byte(longint unsigned addr);
    return 8'hc3 ^ 8'(addr) ^ 8'(addr >> 8);
  endfunction

  // A buffer of n bytes (n may be 0) at align * k + offset, guards filled
  function longint unsigned alloc(int unsigned n, int unsigned align = 1, int unsigned offset = 0);
    longint unsigned addr;
    if (align == 0) align = 1;
    addr = next + GuardBytes;
    addr = ((addr + align - 1) / align) * align + offset;
    if (addr + n + GuardBytes > base + size) begin
      next = base;
      addr = next + GuardBytes;
      addr = ((addr + align - 1) / align) * align + offset;
    end
    next = addr + n + GuardBytes;
    for (int unsigned i = 1; i <= GuardBytes; i++) begin
      mem.write_byte(addr - i, guard_byte(addr - i));
      mem.write_byte(addr + n + i - 1, guard_byte(addr + n + i - 1));
    end
    return addr;
  endfunction

  // Number of guard bytes around [addr, addr + n) that no longer hold their pattern
  function int unsigned guard_damage(longint unsigned addr, int unsigned n,
                                     output longint unsigned first_bad);
    int unsigned bad;
    bad       = 0;
    first_bad = 0;
    for (int unsigned i = 1; i <= GuardBytes; i++) begin
      if (mem.read_byte(addr - i) != guard_byte(addr - i)) begin
        if (bad == 0) first_bad = addr - i;
        bad++;
      end
      if (mem.read_byte(addr + n + i - 1) != guard_byte(addr + n + i - 1)) begin
        if (bad == 0) first_bad = addr + n + i - 1;
        bad++;
      end
    end
    return bad;
  endfunction

endclass : jice_mem_alloc
