# Timing constraints of Jerez-ICE: core clock 500 MHz, APB clock 100 MHz (times in ps, the
# unit of the ASAP7 cell libraries).
# Port delays: 30 % of the period on every input and output, so a unit timed alone keeps its
# port-to-register paths within the clock budget.
set core_period 2000.0
set apb_period  10000.0

if {[llength [get_ports -quiet clk_i]]} {
  create_clock -name core_clk -period $core_period [get_ports clk_i]
}
if {[llength [get_ports -quiet apb_clk_i]]} {
  create_clock -name apb_clk -period $apb_period [get_ports apb_clk_i]
  # The domains meet only through the handshake synchronizers of jice_hs_cdc and jice_sync
  set_clock_groups -asynchronous -group core_clk -group apb_clk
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
set rst_ports [get_ports -quiet {rst_ni apb_rst_ni test_en_i}]
set apb_ports [get_ports -quiet {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_outs  [get_ports -quiet {prdata_o* pready_o pslverr_o irq_o}]

if {[llength $core_ins]} {
  set_input_delay  [expr 0.3 * $core_period] -clock core_clk $core_ins
}
if {[llength $core_outs]} {
  set_output_delay [expr 0.3 * $core_period] -clock core_clk $core_outs
}
if {[llength $apb_ports]} {
  set_input_delay  [expr 0.3 * $apb_period] -clock apb_clk $apb_ports
  set_output_delay [expr 0.3 * $apb_period] -clock apb_clk $apb_outs
}

# Resets and the test enable are asynchronous to the clocks and unbuffered before placement:
# their recovery and removal are checked after clock tree and reset tree synthesis, not here.
if {[llength $rst_ports]} {
  set_false_path -from $rst_ports
}
