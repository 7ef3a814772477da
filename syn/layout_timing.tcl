# Per-corner slack, failing paths and unrouted nets of one routed unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts "cells $cells"

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted $unrouted"

foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    puts [format "%s_%s %.1f" $check $corner $slack]
    if {$slack >= 0} {
      continue
    }
    foreach path_end [find_timing_paths -path_delay $min_max -corner $corner \
                        -group_path_count 20 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      puts [format "path %s %s %s %s %.1f" $check $corner \
              [get_full_name [get_property $path_end startpoint]] \
              [get_full_name [get_property $path_end endpoint]] \
              [get_property $path_end slack]]
    }
  }
}
