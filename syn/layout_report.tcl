# Timing and routing summary of the final layout at both corners. Exits
# non-zero on negative setup or hold slack, or on a missing input.
foreach name {PLATFORM_DIR RESULTS_DIR SDC_FILE} {
  if {![info exists ::env($name)]} {
    puts "ERROR: $name is not set"
    exit 1
  }
}
set def_file $::env(RESULTS_DIR)/6_final.def
if {![file exists $def_file]} {
  puts "ERROR: no final layout at $def_file"
  exit 1
}

read_lef $::env(TECH_LEF)
foreach lef $::env(SC_LEF) {
  read_lef $lef
}
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_def $def_file
read_sdc $::env(SDC_FILE)
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set setup_slack [sta::worst_slack -max]
set hold_slack [sta::worst_slack -min]
puts "setup_worst_slack_ps [format %.1f $setup_slack]"
puts "hold_worst_slack_ps  [format %.1f $hold_slack]"
report_tns
report_check_types -max_slew -max_capacitance -violators

if {$setup_slack < 0 || $hold_slack < 0} {
  puts "ERROR: negative slack"
  exit 1
}
exit 0
