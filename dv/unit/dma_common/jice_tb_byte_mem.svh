// Byte-addressed sparse memory of the testbench. A byte never written reads as pattern(addr), a
// hash of its address and a salt: read buffers need no storage, and guard bytes around write
// buffers are recognised as untouched (touched() is 0 and the value is the pattern).
class jice_tb_byte_mem;

  bit [ 7:0] mem[longint unsigned];
  bit [63:0] salt;

  function new(bit [63:0] salt_i = 64'h6a09_e667_f3bc_c908);
    salt = salt_i;
  endfunction

  function bit [7:0] pattern(longint unsigned a);
    bit [63:0] x;
    x = (64'(a) ^ salt) * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    return x[7:0] ^ x[47:40];
  endfunction

  function bit [7:0] read(longint unsigned a);
    if (mem.exists(a)) return mem[a];
    return pattern(a);
  endfunction

  function void write(longint unsigned a, bit [7:0] v);
    mem[a] = v;
  endfunction

  function bit touched(longint unsigned a);
    return mem.exists(a);
  endfunction

  function void forget(longint unsigned a);
    mem.delete(a);
  endfunction

endclass : jice_tb_byte_mem
