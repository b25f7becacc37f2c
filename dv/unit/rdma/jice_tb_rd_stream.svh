// One read stream of the read DMA test: its segments (address, length), client and user, and
// the words it must produce, computed from the byte model alone. The stream's bytes are the
// segments' bytes in order; word k holds bytes k*DataBytes .. k*DataBytes + DataBytes - 1 in bus
// order, every word is full except the last, which carries last and nbytes = the remainder
// (1..DataBytes) with zeros above. A byte read from a beat with an injected error is zero and
// sets err on the word that holds it (doc/rdma.rst, section "Error handling").
class jice_tb_rd_stream;

  int unsigned                     id;
  longint unsigned                 addr       [$];
  int unsigned                     len        [$];
  jice_rd_client_e                 client;
  bit              [UserWidth-1:0] user;
  jice_rd_data_t                   words      [$];
  int unsigned                     n_err_words     = 0;

  function new(int unsigned id_i);
    id = id_i;
    client = jice_rd_client_e'($urandom_range(5, 0));
    user = UserWidth'($urandom());
  endfunction

  function void add(longint unsigned a, int unsigned n);
    addr.push_back(a);
    len.push_back(n);
  endfunction

  function int unsigned total();
    int unsigned n = 0;
    foreach (len[i]) n += len[i];
    return n;
  endfunction

  function void build(jice_tb_byte_mem mem, jice_tb_axi_rd_slave slv);
    bit [7:0]      bytes[$];
    bit            errs[$];
    bit            e;
    int unsigned   n;
    int unsigned   nw;
    int unsigned   nb;
    jice_rd_data_t w;
    foreach (addr[s]) begin
      for (int unsigned k = 0; k < len[s]; k++) begin
        e = slv.beat_err(addr[s] + k);
        bytes.push_back(e ? 8'h00 : mem.read(addr[s] + k));
        errs.push_back(e);
      end
    end
    n = bytes.size();
    nw = (n + DataBytes - 1) / DataBytes;
    words.delete();
    for (int unsigned i = 0; i < nw; i++) begin
      nb = (n - i * DataBytes < DataBytes) ? n - i * DataBytes : DataBytes;
      w = '0;
      for (int unsigned j = 0; j < nb; j++) begin
        w.data[8*j+:8] = bytes[i*DataBytes+j];
        if (errs[i*DataBytes+j]) w.err = 1'b1;
      end
      w.nbytes = BeatCntWidth'(nb);
      w.last = (i == nw - 1);
      w.client = client;
      w.user = user;
      if (w.err) n_err_words++;
      words.push_back(w);
    end
  endfunction

  function string describe();
    string s;
    s = $sformatf("stream %0d (client %0d user 0x%0h, %0d bytes:", id, client, user, total());
    foreach (addr[i]) s = {s, $sformatf(" 0x%0h+%0d", addr[i], len[i])};
    return {s, ")"};
  endfunction

endclass : jice_tb_rd_stream
