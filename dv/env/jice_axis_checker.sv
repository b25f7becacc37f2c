// Protocol checker of the inline stream port of jice_top (AXI4-Stream, core clock domain).
//
// Ingress, the testbench's own contract as a MAC receive path: payload stable while offered and
// not taken, tkeep contiguous from byte 0 with at least one byte, all bytes on every beat but
// the last. Egress, the port's contract (inline port specification, "Frame format", "Egress"):
// payload and tvalid stable while not taken, tkeep contiguous from byte 0 and all set on every
// beat but the last (the last may be the null beat with no byte), tuser zero on every beat but
// the last, its reserved bit always zero.
module jice_axis_checker #(
  parameter int unsigned DataWidth = 128,
  parameter int unsigned SbWidth = 70,
  parameter int unsigned EsWidth = 8
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  // ingress
  input logic                   s_tvalid_i,
  input logic                   s_tready_i,
  input logic [DataWidth-1:0]   s_tdata_i,
  input logic [DataWidth/8-1:0] s_tkeep_i,
  input logic                   s_tlast_i,
  input logic [SbWidth-1:0]     s_tuser_i,
  // egress
  input logic                   m_tvalid_i,
  input logic                   m_tready_i,
  input logic [DataWidth-1:0]   m_tdata_i,
  input logic [DataWidth/8-1:0] m_tkeep_i,
  input logic                   m_tlast_i,
  input logic [EsWidth-1:0]     m_tuser_i
);

  `include "jice_assert.svh"

  localparam int unsigned DataBytes = DataWidth / 8;

  // tkeep set from byte 0 up without a hole (zero included)
  function automatic logic keep_contiguous(logic [DataBytes-1:0] keep);
    return (keep & (keep + 1'b1)) == '0;
  endfunction

  `JICE_ASSERT(IngressStable_A, s_tvalid_i && !s_tready_i |=> s_tvalid_i && $stable
                                ({s_tdata_i, s_tkeep_i, s_tlast_i, s_tuser_i}))
  // The source keeps the tkeep contract, except in a test that sends tkeep violations on
  // purpose (+inl_keep_errors: the port ends such frames MALFORMED)
  bit keep_errors;
  initial keep_errors = $test$plusargs("inl_keep_errors");
  `JICE_ASSERT(IngressKeep_A, s_tvalid_i && !keep_errors |-> keep_contiguous(s_tkeep_i
                              ) && s_tkeep_i[0])
  `JICE_ASSERT(IngressKeepFull_A, s_tvalid_i && !s_tlast_i && !keep_errors |-> &s_tkeep_i)

  `JICE_ASSERT(EgressStable_A, m_tvalid_i && !m_tready_i |=> m_tvalid_i && $stable
                               ({m_tdata_i, m_tkeep_i, m_tlast_i, m_tuser_i}))
  `JICE_ASSERT(EgressKeep_A, m_tvalid_i |-> keep_contiguous(m_tkeep_i))
  `JICE_ASSERT(EgressKeepFull_A, m_tvalid_i && !m_tlast_i |-> &m_tkeep_i)
  `JICE_ASSERT(EgressUserLast_A, m_tvalid_i && !m_tlast_i |-> m_tuser_i == '0)

endmodule : jice_axis_checker
