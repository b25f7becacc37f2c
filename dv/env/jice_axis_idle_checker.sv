// Checker of the inline stream port of jice_top while it is not built: the ingress never
// accepts a beat (tready low) and the egress never offers one (tvalid low), outside reset.
module jice_axis_idle_checker (
  input logic clk_i,
  input logic rst_ni,
  input logic ingress_tready_i,
  input logic egress_tvalid_i
);

  `include "jice_assert.svh"

  `JICE_ASSERT(IngressNotReady_A, !ingress_tready_i)
  `JICE_ASSERT(EgressNotValid_A, !egress_tvalid_i)

endmodule : jice_axis_idle_checker
