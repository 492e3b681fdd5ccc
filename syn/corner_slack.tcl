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
# Recovery and removal at the flops' reset pins come in their own path group,
# and are reported apart from setup and hold.
proc check_name {path check} {
  set role [$path check_role]
  if {$role in {recovery removal}} {
    return $role
  }
  return $check
}

foreach corner $::env(CORNERS) {
  foreach {check release delay} {setup recovery max hold removal min} {
    array unset worst
    array unset total
    array unset failing
    foreach path [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1] {
      set name [check_name $path $check]
      set slack [$path slack]
      if {![info exists worst($name)] || $slack < $worst($name)} {
        set worst($name) $slack
      }
    }
    foreach path [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1] {
      set name [check_name $path $check]
      set total($name) [expr {[info exists total($name)] ? $total($name) + [$path slack] : [$path slack]}]
      incr failing($name)
    }
    foreach name [list $check $release] {
      if {![info exists worst($name)]} {
        puts $report "corner $corner $name no paths"
        continue
      }
      set sum [expr {[info exists total($name)] ? $total($name) : 0.0}]
      set count [expr {[info exists failing($name)] ? $failing($name) : 0}]
      puts $report [format "corner %s %s worst %.1f total %.1f failing %d" $corner $name \
        [expr {$worst($name) * 1e12}] [expr {$sum * 1e12}] $count]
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
  foreach {check delay} {recovery max removal min} {
    report_checks -path_delay $delay -scenes $corner -path_group asynchronous -group_path_count 30 \
      -endpoint_path_count 1 -format summary > $::env(REPORTS_DIR)/6_worst_${check}_${corner}.rpt
  }
}

# Clock tree latency at each corner, for the tree allowances of the split budget
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner > $::env(REPORTS_DIR)/6_clock_latency_${corner}.rpt
}
