# Worst and total negative slack of setup and hold at each corner of the flow (CORNERS), on the
# database that the flow's open target loaded with its timing (the final one after routing, with
# its extracted parasitics), and the power grid's connectivity (check_power_grid, which the
# flow's grid script leaves commented out: every standard cell and macro power pin reached from
# the grid). Sourced by syn/run_pnr; writes JICE_CORNERS_RPT, one line a corner in ps and one a
# power net, which syn/pnr_report.py reads.
set rpt [open $::env(JICE_CORNERS_RPT) w]
foreach corner $::env(CORNERS) {
  set line "corner $corner"
  foreach {check mm} {setup max hold min} {
    set ws [expr {[sta::worst_slack_scene $corner $mm] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $corner $mm] * 1e12}]
    append line [format " %s_ws %.2f %s_tns %.2f" $check $ws $check $tns]
  }
  puts $rpt $line
  puts "pnr_corners.tcl: $line"
}
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} result]} {
    puts $rpt "power_grid $net fail [string map {"\n" " "} $result]"
  } elseif {$result == 0} {
    puts $rpt "power_grid $net fail (unconnected nodes, see corners.log)"
  } else {
    puts $rpt "power_grid $net ok"
  }
}
close $rpt
