# OpenSTA timing of a synthesized netlist at one corner against syn/jice.sdc (syn/run_synth runs it
# with the slow and then the fast corner's Liberty files).
# Environment: JICE_LIBS (Liberty files of the corner), JICE_NETLIST, JICE_TOP, JICE_SDC.
# Prints the worst paths, then one "figure NAME SLACK" line per figure for syn/synth_report.py:
#   reg2reg_core_clk, reg2reg_apb_clk  register-to-register setup paths of each clock (flops,
#                                      ICG enables and macro pins), port paths excluded
#   group_core_clk, group_apb_clk      every setup path captured by the clock, port paths included
#   cdc                                the bounded data paths of the crossings (set_max_delay)
#   cdc_other                          the number of other timed paths between the clocks; the
#                                      script prints each and exits 1 when there is one
#   hold_core_clk                      register-to-register hold paths of core_clk (ideal clocks)
# The recovery checks of the unbuffered reset nets fall in OpenSTA's "asynchronous" group and are
# left out. A group without paths prints "none".
foreach lib $env(JICE_LIBS) { read_liberty $lib }
read_verilog $env(JICE_NETLIST)
link_design $env(JICE_TOP)
read_sdc $env(JICE_SDC)

proc worst_slack {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} { return none }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

proc worst_hold {args} {
  set ends [find_timing_paths -path_delay min -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} { return none }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

proc report_worst {title args} {
  puts "==== $title"
  report_checks -path_delay max -group_path_count 1 -digits 1 -fields {fanout} {*}$args
}

# Sequential start and end points: flops, the enable pins of the ICG cells and the pins of the
# memory macros (which have timing arcs but no flop model)
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
set icgs [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
set from_pins [all_registers -clock_pins]
set to_pins [all_registers -data_pins]
if {[llength $macros]} {
  set from_pins [concat $from_pins [get_pins -of_objects $macros -filter "name == clk"]]
  set to_pins [concat $to_pins [get_pins -of_objects $macros -filter "direction == input"]]
}
if {[llength $icgs]} {
  set to_pins [concat $to_pins [get_pins -of_objects $icgs -filter "name == ENA"]]
}

check_setup -verbose
report_worst "all setup paths, one per path group"
set clocks {}
foreach clk {core_clk apb_clk} {
  if {[llength [get_clocks -quiet $clk]]} {
    lappend clocks $clk
    report_worst "register to register, $clk" -path_group $clk -from $from_pins -to $to_pins
  }
}

foreach clk {core_clk apb_clk} {
  if {[lsearch $clocks $clk] >= 0} {
    puts "figure reg2reg_$clk [worst_slack -path_group $clk -from $from_pins -to $to_pins]"
    puts "figure group_$clk [worst_slack -path_group $clk]"
  } else {
    puts "figure reg2reg_$clk none"
    puts "figure group_$clk none"
  }
}
if {[llength $clocks] > 1} {
  puts "figure cdc [worst_slack -path_group [list {path delay}]]"
} else {
  puts "figure cdc none"
}
# Paths between the clocks. The domains may meet only in the handshake crossings (jice_hs_cdc):
# the data word (src_data_q to dst_data_q, bounded by set_max_delay in the SDC) and the req and
# ack flops into the first synchronizer stage (a false path in the SDC, so not reported here).
# The other path allowed is the asynchronous assertion of the reset synchronizers (jice_rst_sync),
# whose reset pins take both reset ports: their recovery and removal checks against the other
# clock's port delay are left out (the release is synchronized by the cell's two flops). Every
# other timed path from one clock to the other, setup or hold, is a crossing outside the
# common cells and fails the run. One path per end point is listed: a second path into a
# crossing's destination flop, behind its data-word path, is not seen (a known issue).
proc cross_paths {from to} {
  set bad {}
  foreach delay {max min} {
    foreach path [find_timing_paths -path_delay $delay -from [get_clocks $from] \
                    -to [get_clocks $to] -group_path_count 100000 -endpoint_path_count 1] {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      if {[string match {*_cdc*src_data_q*} $start] && ([string match {*_cdc*dst_data_q*} $end] ||
                                                      [string match {*_cdc*dst_data_o*} $end])} {
        continue
      }
      if {[string match {*_rst_sync*} $end] && [regexp {/(RESETN|SETN)$} $end]} {
        continue
      }
      lappend bad "$delay $from -> $to: $start -> $end"
    }
  }
  return $bad
}
if {[llength $clocks] > 1} {
  set other [concat [cross_paths apb_clk core_clk] [cross_paths core_clk apb_clk]]
  puts "==== paths between the clocks outside the handshake crossings: [llength $other]"
  foreach p [lrange $other 0 49] { puts "  $p" }
  puts "figure cdc_other [llength $other]"
  if {[llength $other]} {
    puts "ERROR: [llength $other] timed paths between core_clk and apb_clk outside jice_hs_cdc"
    exit 1
  }
} else {
  puts "figure cdc_other none"
}

if {[lsearch $clocks core_clk] >= 0} {
  report_checks -path_delay min -group_path_count 1 -digits 1 -path_group core_clk \
    -from $from_pins -to $to_pins
  puts "figure hold_core_clk [worst_hold -path_group core_clk -from $from_pins -to $to_pins]"
} else {
  puts "figure hold_core_clk none"
}
