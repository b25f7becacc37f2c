// top_lists: gather and scatter list entries against the programming model ("Descriptor" and
// "Status codes"): the reserved bytes 10..15 of an entry are ignored, and the checks of a list
// run AAD, text, output, entries in order, each entry read error, then length (zero length,
// ninth entry, sum past the field: detail 7), then pointer (bits at or above AddrWidth: detail
// 6). Each case builds a gather job, changes its list entries in memory before it is posted (the
// model predicts from the memory as posted) and states the outcome it means to cause:
//   reserved bytes set in every entry of the three lists, one to eight entries, encryption and
//   decryption, also with a list that crosses a 4 KiB page: ST_OK and correct output
//   zero length and a high pointer in one entry: detail 7 (length before pointer)
//   high pointer and reserved bytes in one entry: detail 6 (reserved bytes ignored)
//   high pointer in an entry whose length passes the sum: detail 7 (the sum before the pointer)
//   high pointer in entry 1 and zero length in entry 2: detail 6 (entries in order)
//   zero length in the AAD list and a high pointer in the text list: detail 7 (AAD list first)
//   read error on an AAD entry and a high pointer in the text list: ST_RD_ERR
//   read error on the entry after the end of a list (read with it) and a high pointer in the
//   next list: detail 6 (entries past the sum are not checked)
//   read error on the second half of an entry (bytes 8..15): ST_RD_ERR
// Then jobs with random lists and reserved bytes run several at a time on both queues.
class jice_test_lists extends jice_test_base;

  int unsigned n_jobs;

  localparam bit [63:0] HighBit = 64'd1 << 50;  // a pointer bit above AddrWidth

  function new(jice_env env);
    super.new("top_lists", env);
    max_cycles = 1_000_000;
    n_jobs     = 0;
  endfunction

  virtual task body();
    bring_up(2, 5);
    env.slv.set_random(40, 80);
    install_keys(4);
    reserved_ignored();
    precedence();
    concurrent();
    jice_env_report::info($sformatf("top_lists: %0d jobs", n_jobs));
  endtask

  // Address of entry e of list k (0 AAD, 1 text, 2 output) of a built job
  static function longint unsigned ent_addr(jice_job j, int unsigned k, int unsigned e);
    return j.list_addr[k] + ListEntryBytes * e;
  endfunction

  // Reserved bytes 10..15 of every entry of every list of the job
  function void set_reserved(jice_job j);
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned e = 0; e < j.list_len[k]; e++) begin
        for (int unsigned b = 10; b < ListEntryBytes; b++) begin
          env.mem.write_byte(ent_addr(j, k, e) + b, 8'($urandom_range(255, 1)));
        end
      end
    end
  endfunction

  function void set_len(jice_job j, int unsigned k, int unsigned e, int unsigned len);
    env.mem.write_byte(ent_addr(j, k, e) + 8, 8'(len));
    env.mem.write_byte(ent_addr(j, k, e) + 9, 8'(len >> 8));
  endfunction

  function void set_high(jice_job j, int unsigned k, int unsigned e);
    env.mem.write_u64(ent_addr(j, k, e), env.mem.read_u64(ent_addr(j, k, e)) | HighBit);
  endfunction

  // Move list k of a built job to a place that crosses a 4 KiB page after `first_entries` entries
  function void move_across_page(jice_job j, int unsigned k, int unsigned first_entries);
    longint unsigned a;
    int unsigned     n;
    n = j.list_len[k] + 1;  // with the zero-length entry after the list
    a = env.alloc.alloc(2 * AxiPageBytes, AxiPageBytes,
                        AxiPageBytes - ListEntryBytes * first_entries);
    for (int unsigned i = 0; i < ListEntryBytes * n; i++) begin
      env.mem.write_byte(a + i, env.mem.read_byte(j.list_addr[k] + i));
    end
    j.list_addr[k] = a;
    case (k)
      0: j.desc.aad_ptr = a;
      1: j.desc.text_ptr = a;
      default: j.desc.out_ptr = a;
    endcase
  endfunction

  // A gather job with k AAD, text and output entries
  function jice_job list_job(int unsigned q, int unsigned k, int unsigned aad_len,
                             int unsigned text_len);
    jice_job j;
    j = new_job(q, 8'(k % 4), 1'b0, 12, aad_len, text_len, 16, 1'b0, 1'b1);
    jice_job::split(j.aad.size(), k, j.aad_segs);
    jice_job::split(j.text.size(), k, j.text_segs);
    jice_job::split(j.text.size(), (k % 8) + 1, j.out_segs);
    return j;
  endfunction

  task post_one(jice_job j, jice_status_e st, jice_mal_e det);
    j.expect_status(st, det);
    env.sw.submit(j);
    env.sw.wait_all();
    n_jobs++;
    if (st != ST_OK) begin
      env.sw.check_err_info(st, det, j.q, 16'(j.idx));
      env.sw.check_irq();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  task reserved_ignored();
    jice_env_report::info("reserved entry bytes are ignored");
    for (int unsigned k = 1; k <= MaxListEntries; k++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        jice_job j;
        j = list_job(k % 2, k, 10 * k + 3, 25 * k + d);
        if (d == 1) make_decrypt(j);
        j.build(env.mem, env.alloc);
        set_reserved(j);
        post_one(j, ST_OK, MAL_NONE);
      end
    end
    // lists that cross a page: the walk continues each at the next page
    for (int unsigned first_entries = 1; first_entries <= 3; first_entries++) begin
      jice_job j;
      j = list_job(0, 5, 50, 80);
      j.build(env.mem, env.alloc);
      move_across_page(j, 0, first_entries);
      move_across_page(j, 1, first_entries + 1);
      move_across_page(j, 2, 1);
      set_reserved(j);
      post_one(j, ST_OK, MAL_NONE);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  task precedence();
    jice_job         j;
    longint unsigned a;
    jice_env_report::info("order of the list entry checks");
    // zero length and a high pointer in one entry: the length first
    j = list_job(0, 3, 30, 60);
    j.build(env.mem, env.alloc);
    set_len(j, 1, 1, 0);
    set_high(j, 1, 1);
    post_one(j, ST_MALFORMED, MAL_LIST);
    // high pointer and reserved bytes in one entry: the reserved bytes do not count
    j = list_job(1, 2, 30, 60);
    j.build(env.mem, env.alloc);
    set_reserved(j);
    set_high(j, 2, 0);
    post_one(j, ST_MALFORMED, MAL_ADDR);
    // high pointer in an entry whose length passes the sum: the length sum first
    j = list_job(0, 2, 30, 60);
    j.build(env.mem, env.alloc);
    set_high(j, 0, 1);
    set_len(j, 0, 1, 200);
    post_one(j, ST_MALFORMED, MAL_LIST);
    // high pointer in entry 1, zero length in entry 2: the entries in order
    j = list_job(1, 4, 40, 60);
    j.build(env.mem, env.alloc);
    set_high(j, 1, 1);
    set_len(j, 1, 2, 0);
    post_one(j, ST_MALFORMED, MAL_ADDR);
    // zero length in the AAD list, high pointer in the text list: the AAD list first
    j = list_job(0, 3, 30, 60);
    j.build(env.mem, env.alloc);
    set_len(j, 0, 2, 0);
    set_high(j, 1, 0);
    post_one(j, ST_MALFORMED, MAL_LIST);
    // read error on an AAD entry, high pointer in the text list
    j = list_job(1, 3, 30, 60);
    j.build(env.mem, env.alloc);
    set_high(j, 1, 0);
    a = ent_addr(j, 0, 1);
    env.mem.add_rd_err(a, ListEntryBytes, AxiRespSlv);
    post_one(j, ST_RD_ERR, MAL_NONE);
    env.mem.remove_errs_at(a);
    // read error on the entry after the end of the AAD list (read with it), high pointer in
    // the text list: entries past the sum are not checked
    j = list_job(0, 1, 30, 60);
    j.build(env.mem, env.alloc);
    set_high(j, 1, 0);
    a = ent_addr(j, 0, 1);
    env.mem.add_rd_err(a, ListEntryBytes, AxiRespDec);
    post_one(j, ST_MALFORMED, MAL_ADDR);
    env.mem.remove_errs_at(a);
    // read error on bytes 8..15 of an entry only (its second bus word at 64 bits)
    j = list_job(1, 2, 30, 60);
    j.build(env.mem, env.alloc);
    a = ent_addr(j, 2, 1) + 8;
    env.mem.add_rd_err(a, 8, AxiRespSlv);
    post_one(j, ST_RD_ERR, MAL_NONE);
    env.mem.remove_errs_at(a);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random lists with reserved bytes, several jobs in flight on both queues, gather and compact
  // jobs mixed, so that walks overlap
  task concurrent();
    jice_env_report::info("concurrent list walks");
    for (int unsigned i = 0; i < 40; i++) begin
      jice_job j;
      j = new_job(i % 2, 8'(i % 4), 1'b0, 12, $urandom_range(300), $urandom_range(400), 16, 1'b0,
                  (i % 3) != 2);
      j.max_segs = $urandom_range(MaxListEntries, 1);
      if (i % 4 == 1) make_decrypt(j);
      j.build(env.mem, env.alloc);
      if (j.gather) set_reserved(j);
      j.expect_status(ST_OK);
      env.sw.post(j);
      n_jobs++;
    end
    env.sw.wait_all();
  endtask

endclass : jice_test_lists
