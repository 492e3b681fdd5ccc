# Routed nets and slack at each corner, for the layout check
# The flow's own report gives the worst slack over all corners only, so we time
# each corner by itself here, after the final extraction.

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Worst slack, total negative slack and failing endpoints, in ps
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1] {
      set slack [$path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1] {
      set total [expr {$total + [$path slack]}]
      incr failing
    }
    if {$worst eq ""} {
      puts $report "corner $corner $check no paths"
    } else {
      puts $report [format "corner %s %s worst %.1f total %.1f failing %d" $corner $check \
        [expr {$worst * 1e12}] [expr {$total * 1e12}] $failing]
    }
  }
}
close $report

# Worst paths at each corner, one per endpoint, for the RTL
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 30 -endpoint_path_count 1 \
      -format summary > $::env(REPORTS_DIR)/6_worst_${check}_${corner}.rpt
  }
}
