// Assertion macros of Jerez-ICE, included by every module.
//
// JICE_ASSERT         concurrent property, checked on the rising clock edge outside reset
// JICE_ASSERT_KNOWN   signal holds no X or Z outside reset (bites in 4-state simulators only)
// JICE_ASSERT_ONEHOT0 at most one bit set
// JICE_STATIC_ASSERT  elaboration-time check of parameters, placed at module scope
//
// Synthesis and the structural elaboration check define JICE_NO_ASSERT; the elaboration-time
// parameter checks stay active everywhere.
`ifndef JICE_ASSERT_SVH
`define JICE_ASSERT_SVH

`ifndef JICE_NO_ASSERT

`define JICE_ASSERT(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) (prop_)) \
    else $error("%m: %s failed", `"name_`");

`define JICE_ASSERT_KNOWN(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni) \
  `JICE_ASSERT(name_, !$isunknown(sig_), clk_, rst_n_)

`define JICE_ASSERT_ONEHOT0(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni) \
  `JICE_ASSERT(name_, $onehot0(sig_), clk_, rst_n_)

`else

`define JICE_ASSERT(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni)
`define JICE_ASSERT_KNOWN(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni)
`define JICE_ASSERT_ONEHOT0(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni)

`endif

`define JICE_STATIC_ASSERT(name_, cond_, msg_) \
  if (!(cond_)) begin : name_ \
    $error("%m: %s", msg_); \
  end

`endif
