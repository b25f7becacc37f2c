// Consumer and checker of the read DMA's packed words. drive() sets data_ready with probability
// pct_ready; sample() compares every transferred word with the oldest expected word (data over
// the whole bus width, nbytes, last, err, client, user) and checks the stream contract: a word
// offered without ready stays offered, unchanged, until it transfers.
class jice_tb_rd_sink;

  typedef struct {
    jice_rd_data_t w;
    int unsigned   sid;
    int unsigned   widx;
  } exp_t;

  virtual jice_tb_rdma_port_if vif;
  exp_t exp[$];
  string sdesc[int unsigned];
  int unsigned pct_ready = 100;
  int unsigned n_words = 0;
  int unsigned n_err_words = 0;
  longint unsigned last_cycle = 0;
  bit mark_armed = 1'b0;  // time-stamp the next word in mark_cycle
  longint unsigned mark_cycle = 0;
  bit stalled = 1'b0;
  jice_rd_data_t stalled_word;

  function new(virtual jice_tb_rdma_port_if vif_i);
    vif = vif_i;
  endfunction

  function void expect_stream(jice_tb_rd_stream s);
    exp_t e;
    foreach (s.words[i]) begin
      e.w = s.words[i];
      e.sid = s.id;
      e.widx = i;
      exp.push_back(e);
    end
    sdesc[s.id] = s.describe();
  endfunction

  function void drive();
    vif.data_ready = jice_tb_chance(pct_ready);
  endfunction

  function void check(jice_rd_data_t got);
    exp_t e;
    if (exp.size() == 0) begin
      jice_tb_report::fail($sformatf(
                           "unexpected word: data 0x%0h nbytes %0d last %0d err %0d",
                           got.data,
                           got.nbytes,
                           got.last,
                           got.err
                           ));
      return;
    end
    e = exp.pop_front();
    if (got !== e.w) begin
      jice_tb_report::fail($sformatf(
                           {
                             "%s word %0d:\n  expected data 0x%032h nbytes %0d last %0d",
                             " err %0d client %0d user 0x%0h\n  got      data 0x%032h",
                             " nbytes %0d last %0d err %0d client %0d user 0x%0h"
                           },
                           sdesc[e.sid],
                           e.widx,
                           e.w.data,
                           e.w.nbytes,
                           e.w.last,
                           e.w.err,
                           e.w.client,
                           e.w.user,
                           got.data,
                           got.nbytes,
                           got.last,
                           got.err,
                           got.client,
                           got.user
                           ));
    end
    if (e.w.last) sdesc.delete(e.sid);
    if (got.err) n_err_words++;
    if (mark_armed) begin
      mark_cycle = jice_tb_report::cycle;
      mark_armed = 1'b0;
    end
    last_cycle = jice_tb_report::cycle;
    n_words++;
  endfunction

  function bit sample ();
    if (stalled) begin
      if (!vif.data_valid) jice_tb_report::fail("data_valid dropped before its transfer");
      else if (vif.data !== stalled_word)
        jice_tb_report::fail("data payload changed while stalled");
    end
    stalled = vif.data_valid && !vif.data_ready;
    stalled_word = vif.data;
    if (vif.data_valid && vif.data_ready) begin
      check(vif.data);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void reset();
    exp.delete();
    sdesc.delete();
    stalled = 1'b0;
  endfunction

endclass : jice_tb_rd_sink
