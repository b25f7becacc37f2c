// Agent of the inline stream port while the port is not built. It drives the ingress idle
// (tvalid low, random data) and the egress ready at random, and counts cycles in which the
// ingress shows tready or the egress shows tvalid; the test fails on any such cycle.
class jice_axis_idle_agent;

  virtual jice_axis_src_if #(DataWidth, SidebandWidth)     ingress_vif;
  virtual jice_axis_snk_if #(DataWidth, EgressStatusWidth) egress_vif;
  longint unsigned                                         ingress_ready_cycles;
  longint unsigned                                         egress_valid_cycles;

  function new(virtual jice_axis_src_if #(DataWidth, SidebandWidth) ingress_vif,
               virtual jice_axis_snk_if #(DataWidth, EgressStatusWidth) egress_vif);
    this.ingress_vif     = ingress_vif;
    this.egress_vif      = egress_vif;
    ingress_ready_cycles = 0;
    egress_valid_cycles  = 0;
  endfunction

  task run();
    ingress_vif.src_cb.tvalid <= 1'b0;
    ingress_vif.src_cb.tdata  <= '0;
    ingress_vif.src_cb.tkeep  <= '0;
    ingress_vif.src_cb.tlast  <= 1'b0;
    ingress_vif.src_cb.tuser  <= '0;
    egress_vif.snk_cb.tready  <= 1'b0;
    fork
      forever begin
        @(ingress_vif.src_cb);
        ingress_vif.src_cb.tdata <= {DataWidth / 32{$urandom()}};
        if (ingress_vif.src_cb.rst_n && ingress_vif.src_cb.tready) begin
          if (ingress_ready_cycles == 0) begin
            jice_env_report::error("inline ingress shows tready although the port is not built");
          end
          ingress_ready_cycles++;
        end
      end
      forever begin
        @(egress_vif.snk_cb);
        egress_vif.snk_cb.tready <= ($urandom_range(1) == 1);
        if (egress_vif.snk_cb.rst_n && egress_vif.snk_cb.tvalid) begin
          if (egress_valid_cycles == 0) begin
            jice_env_report::error("inline egress shows tvalid although the port is not built");
          end
          egress_valid_cycles++;
        end
      end
    join_none
  endtask

endclass : jice_axis_idle_agent
