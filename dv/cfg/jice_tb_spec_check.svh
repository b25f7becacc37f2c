// Elaboration-time checks of the testbenches: an RTL package value, width or field position
// against the specification's, placed at module or interface scope. A difference stops the build
// with an error that names the field (and, for values, both numbers).
//
// JICE_SPEC_VALUE(name_, what_, rtl_, spec_)  the two values are equal
// JICE_SPEC_FIELD(name_, what_, rtl_t_, spec_t_, field_)  field field_ occupies the same bits of
//   the packed struct rtl_t_ as of the specification's struct spec_t_ (the struct widths are
//   compared on their own)
// JICE_SPEC_BIT(name_, what_, rtl_t_, field_, bit_)  the one-bit field field_ of rtl_t_ is bit bit_
`ifndef JICE_TB_SPEC_CHECK_SVH
`define JICE_TB_SPEC_CHECK_SVH

`define JICE_SPEC_VALUE(name_, what_, rtl_, spec_) \
  if (int'(rtl_) != int'(spec_)) begin : name_ \
    $error("RTL package differs from the specification: %s is %0d in the RTL, %0d specified", \
           what_, int'(rtl_), int'(spec_)); \
  end

`define JICE_SPEC_FIELD(name_, what_, rtl_t_, spec_t_, field_) \
  if (1) begin : name_ \
    localparam spec_t_ SpecOnes = '{field_: '1, default: '0}; \
    localparam rtl_t_ RtlFromSpec = rtl_t_'(SpecOnes); \
    if (($bits(RtlFromSpec.field_) != $countones(SpecOnes)) || \
        ($countones(RtlFromSpec.field_) != $countones(SpecOnes))) begin : g_differs \
      $error("RTL package differs from the specification: field %s is not at its bits", what_); \
    end \
  end

`define JICE_SPEC_BIT(name_, what_, rtl_t_, field_, bit_) \
  if (1) begin : name_ \
    localparam rtl_t_ RtlOne = rtl_t_'(1 << (bit_)); \
    if (RtlOne.field_ != 1'b1) begin : g_differs \
      $error("RTL package differs from the specification: %s is not bit %0d", what_, bit_); \
    end \
  end

`endif
