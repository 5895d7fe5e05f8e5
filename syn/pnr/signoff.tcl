# Routing and timing figures of the finished layout, one section each

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
set block [ord::get_db_block]

# Cells
set physical_only [find_physical_only_masters]
set logic_cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr logic_cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $signoff "== cells =="
puts $signoff "cells $logic_cells"
puts $signoff "macros $macros"

# Routing
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
# The block also holds the global router's congestion markers, so only the
# category of this check is counted.
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -marker_name signoff_drc
set drc_violations [[$block findMarkerCategory signoff_drc] getMarkerCount]
puts $signoff "== routing =="
puts $signoff "signal nets $signal_nets"
puts $signoff "unrouted nets $unrouted_nets"
puts $signoff "drc violations $drc_violations"

# Checks that the router adds, from the hook named by the calling make
if {[info exists ::env(PNR_SIGNOFF_HOOK)] && $::env(PNR_SIGNOFF_HOOK) ne ""} {
  source $::env(PNR_SIGNOFF_HOOK)
}

# Clocks
puts $signoff "== clocks =="
foreach clock [all_clocks] {
  puts $signoff "clock [get_name $clock] period [format %.3f [get_property $clock period]]"
}

# Timing by corner
# Slacks are taken per endpoint, so the total is the sum over failing
# endpoints, as in the flow's own figures.
foreach corner $::env(CORNERS) {
  puts $signoff "== timing $corner =="
  foreach {check delay} {setup max hold min} {
    set worst ""
    set total 0.0
    set failing 0
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    if {$worst eq ""} {
      puts $signoff "$check endpoints 0"
      continue
    }
    puts $signoff "$check endpoints [llength $ends]"
    puts $signoff "$check worst slack [format %.3f $worst]"
    puts $signoff "$check total negative slack [format %.3f $total]"
    puts $signoff "$check failing endpoints $failing"
  }
}
close $signoff
