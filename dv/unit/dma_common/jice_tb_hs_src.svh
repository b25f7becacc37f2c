// Valid/ready source of one stream: items queued by the test leave in order. drive() (falling
// clock edge) raises valid with probability pct_valid when an item waits; valid and the item are
// then held until sample() sees ready, the transfer of the coming rising edge.
class jice_tb_hs_src #(
  type T = logic
);

  T                q         [$];
  T                item;
  bit              valid          = 1'b0;
  int unsigned     pct_valid      = 100;
  int unsigned     n_sent         = 0;
  longint unsigned last_cycle     = 0;

  function void push(T x);
    q.push_back(x);
  endfunction

  function void drive();
    if (!valid && q.size() > 0 && jice_tb_chance(pct_valid)) begin
      item  = q.pop_front();
      valid = 1'b1;
    end
  endfunction

  // Returns 1 when the item transfers at the coming edge
  function bit sample (bit ready);
    if (valid && ready) begin
      valid = 1'b0;
      n_sent++;
      last_cycle = jice_tb_report::cycle;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit empty();
    return !valid && q.size() == 0;
  endfunction

  function void reset();
    q.delete();
    valid = 1'b0;
  endfunction

endclass : jice_tb_hs_src
