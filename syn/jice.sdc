# Timing constraints of Jerez-ICE: core clock 500 MHz, APB clock 100 MHz (times in ps, the
# unit of the ASAP7 cell libraries).
# Port delays, taken from the clock pin of a flop of the block (below): a maximum of 30 % of the
# period on every input and output, so a unit timed alone keeps its port-to-register paths within
# the clock budget; a minimum of 0 on every input (the outside flop's data may change as the
# clock reaches it: no clock-to-Q delay counted) and of -port_hold_ps on every output (a
# receiving flop that needs the data held port_hold_ps after the clock reaches it; the ASAP7
# DFFHQNx1 hold stays below about 16 ps over the fast corner's table), so that the hold checks
# at the ports can fail.
# The flow reads its synthesis clock target from the "set clk_period" line.
set clk_period 2000.0
set apb_period 10000.0
set port_hold_ps 20.0

if {[llength [get_ports -quiet clk_i]]} {
  create_clock -name core_clk -period $clk_period [get_ports clk_i]
}
if {[llength [get_ports -quiet apb_clk_i]]} {
  create_clock -name apb_clk -period $apb_period [get_ports apb_clk_i]
}

# Ports by group; the core-domain data ports are all the others
set special {clk_i apb_clk_i rst_ni apb_rst_ni test_en_i psel_i penable_i pwrite_i paddr_i pwdata_i
             pstrb_i pprot_i prdata_o pready_o pslverr_o irq_o}
proc jice_base {port} { regsub {\[[0-9]+\]$} [get_full_name $port] {} }
set core_ins  {}
set core_outs {}
foreach p [all_inputs] {
  if {[lsearch -exact $special [jice_base $p]] < 0} { lappend core_ins $p }
}
foreach p [all_outputs] {
  if {[lsearch -exact $special [jice_base $p]] < 0} { lappend core_outs $p }
}
set apb_ports [get_ports -quiet {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_outs  [get_ports -quiet {prdata_o* pready_o pslverr_o irq_o}]

# The outside flops that drive and receive the ports sit on the same clock tree as this block's
# flops: every port delay is taken from the clock's arrival at the clock pin of one flop of the
# block (-reference_pin), so that, once the flow propagates the clocks, a port's hold check
# compares its data path with the skew between flops, not with the whole insertion delay (an
# ideal outside clock would need a hold buffer chain as long as the clock tree on every input).
# With ideal clocks (synthesis) the reference pin's arrival is 0.
proc jice_ref_pin {clk} {
  set names {}
  foreach pin [all_registers -clock $clk -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] == 0} { error "jice.sdc: no flop of clock $clk for the port reference" }
  return [get_pins [lindex [lsort $names] 0]]
}
if {[llength $core_ins] || [llength $core_outs]} {
  set core_ref [jice_ref_pin core_clk]
}
if {[llength $core_ins]} {
  set_input_delay  -max [expr 0.3 * $clk_period] -clock core_clk -reference_pin $core_ref \
    $core_ins
  set_input_delay  -min 0.0 -clock core_clk -reference_pin $core_ref $core_ins
}
if {[llength $core_outs]} {
  set_output_delay -max [expr 0.3 * $clk_period] -clock core_clk -reference_pin $core_ref \
    $core_outs
  set_output_delay -min [expr -$port_hold_ps] -clock core_clk -reference_pin $core_ref \
    $core_outs
}

# Functional timing: the test enable is held at 0 (scan shift is not timed at the stated clock).
if {[llength [get_ports -quiet test_en_i]]} {
  set_case_analysis 0 [get_ports test_en_i]
}

# Resets: an input delay, no false path, so that recovery and removal at the register reset pins
# are timed against the propagated clocks once the flow has buffered the reset nets (from clock
# tree synthesis on). Before placement the nets are unbuffered and these checks fall in the
# asynchronous path group, which the synthesis report leaves out. In a unit run the reset port
# stands for the output of the top level's reset synchronizer, a flop of the same clock.
foreach {port clk period} {rst_ni core_clk clk_period apb_rst_ni apb_clk apb_period} {
  if {[llength [get_ports -quiet $port]] && [llength [get_clocks -quiet $clk]]} {
    set ref [jice_ref_pin $clk]
    set_input_delay -max [expr 0.3 * [set $period]] -clock $clk -reference_pin $ref \
      [get_ports $port]
    set_input_delay -min 0.0 -clock $clk -reference_pin $ref [get_ports $port]
  }
}

# Clock uncertainty (jitter and skew margin before the clock tree exists), the drive of every
# input (a BUFx2 of the library with a 50 ps transition) and the load of every output (four BUFx2
# inputs, about 2 fF in the library's capacitance unit).
set_clock_uncertainty -setup 50.0 [all_clocks]
set_clock_uncertainty -hold 10.0 [all_clocks]
set data_ins {}
foreach p [all_inputs] {
  if {[lsearch -exact {clk_i apb_clk_i} [jice_base $p]] < 0} { lappend data_ins $p }
}
if {[llength $data_ins]} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 50.0 \
    -input_transition_fall 50.0 $data_ins
}
set_load 2.0 [all_outputs]

# APB clock domain. The domains meet only in jice_hs_cdc (jice_regs): a request/acknowledge
# handshake whose req and ack cross through two-flop synchronizers (jice_sync) and whose data
# word crosses flop to flop, static from the rise of req until the destination has captured it.
if {[llength [get_clocks -quiet apb_clk]]} {
  if {[llength $apb_ports]} {
    set apb_ref [jice_ref_pin apb_clk]
    set_input_delay  -max [expr 0.3 * $apb_period] -clock apb_clk -reference_pin $apb_ref \
      $apb_ports
    set_input_delay  -min 0.0 -clock apb_clk -reference_pin $apb_ref $apb_ports
    set_output_delay -max [expr 0.3 * $apb_period] -clock apb_clk -reference_pin $apb_ref \
      $apb_outs
    set_output_delay -min [expr -$port_hold_ps] -clock apb_clk -reference_pin $apb_ref \
      $apb_outs
  }

  # The bound between the clocks is scoped to the data word of each handshake crossing
  # (jice_hs_cdc: src_data_q to dst_data_q, both directions): one core period of wire and logic
  # delay, without the clocks' phase relation. The destination captures the word at least two
  # destination cycles after req rose (two synchronizer flops), so one period of the faster
  # clock leaves more than one cycle of margin for the req synchronizer to resolve in either
  # direction, and it bounds the skew between the word's bits. OpenSTA's form of a
  # datapath-only bound is -ignore_clock_latency (it has no -datapath_only); the hold checks of
  # these paths are cut, as their edges have no fixed relation. Every other path between the
  # clocks keeps its default (synchronous) check and syn/sta.tcl fails when one exists.
  set cdc_src [get_cells -quiet -hierarchical {*_cdc*src_data_q*}]
  # (synthesis may name the destination flops after the output they drive, dst_data_o)
  set cdc_dst [get_cells -quiet -hierarchical {*_cdc*dst_data_q* *_cdc*dst_data_o*}]
  if {[llength $cdc_src] == 0 || [llength $cdc_dst] == 0} {
    error "jice.sdc: no handshake crossing data flops (src_data_q, dst_data_q) found"
  }
  set_max_delay -ignore_clock_latency $clk_period -from $cdc_src -to $cdc_dst
  set_false_path -hold -from $cdc_src -to $cdc_dst

  # The first flop of each req and ack synchronizer samples a level that may change at any time
  # in its cycle: its setup check is meaningless, metastability resolves in the second flop, and a
  # late bit is only seen one destination cycle later, which the handshake tolerates. The
  # exception starts at the dedicated req and ack flops only, so any other logic reaching a
  # synchronizer input stays timed (and fails the check of syn/sta.tcl).
  set sync_first [get_cells -quiet -hierarchical {*u_req_sync*meta_q* *u_ack_sync*meta_q*}]
  set sync_from [get_cells -quiet -hierarchical {*_cdc*src_req_q* *_cdc*dst_ack_q*}]
  if {[llength $sync_first] == 0 || [llength $sync_from] == 0} {
    error "jice.sdc: no synchronizer first stage or req/ack flop of jice_hs_cdc found"
  }
  set_false_path -from $sync_from -to $sync_first
}
