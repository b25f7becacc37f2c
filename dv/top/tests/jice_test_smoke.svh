// top_smoke: one queue, one AES-128 encryption job with a 96-bit IV, 16 bytes of AAD and 64
// bytes of text, checked against the model (output, tag, completion record, guards), with the
// completion interrupt enabled and checked.
class jice_test_smoke extends jice_test_base;

  function new(jice_env env);
    super.new("top_smoke", env);
    max_cycles = 200_000;
  endfunction

  virtual task body();
    jice_job j;
    bring_up(1, 4, 32'h0000_03ff);
    env.install(8'd0, KEY_128, jice_env::rand_key(KEY_128));
    j     = new_job(0, 8'd0, 1'b0, 12, 16, 64);
    j.irq = 1'b1;
    j.expect_status(ST_OK);
    env.sw.use_irq = 1'b1;
    run_one(j);
    env.sw.check_irq();
  endtask

endclass : jice_test_smoke
