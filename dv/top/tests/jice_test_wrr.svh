// top_wrr: weighted round robin shares under saturation (programming model, "Rings and
// doorbells": a queue with WEIGHT w starts up to w jobs before the next queue with work). Short
// jobs saturate every queue; each queue's share of the jobs in a window of whole rounds must be
// its weight over the sum of the weights, within 5 %. Weights 5 to 15, so that a queue's turn is
// longer than its four prefetched descriptors and it must keep its turn while its refills are in
// flight; run twice with the weights in two orders. The memory answers with random latency and
// backpressure.
class jice_test_wrr extends jice_test_base;

  function new(jice_env env);
    super.new("top_wrr", env);
    max_cycles = 3_000_000;
  endfunction

  virtual task body();
    int unsigned w_up   [$];
    int unsigned w_down [$];
    int unsigned rounds;
    bit          ok;
    bring_up(SpecNumQueues, 6);
    env.slv.set_random(60, 80);
    if (SpecNumQueues == 1) begin
      jice_env_report::error("top_wrr needs at least two queues");
      return;
    end
    // weights from 5 to 15 spread over the queues, then the same set in another order
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      w_up.push_back(5 + (10 * q) / (SpecNumQueues - 1));
    end
    for (int unsigned q = 0; q < SpecNumQueues; q++) begin
      w_down.push_back(w_up[(q*3+1)%SpecNumQueues]);
    end
    rounds = (SpecNumQueues > 2) ? 10 : 30;
    jice_env_report::info($sformatf("WRR shares, weights %p", w_up));
    jice_sched_probe::wrr_shares(this, w_up, rounds, 1'b1, ok);
    jice_env_report::info($sformatf("WRR shares, weights %p", w_down));
    jice_sched_probe::wrr_shares(this, w_down, rounds, 1'b1, ok);
  endtask

endclass : jice_test_wrr
