# Synthesis of one top at the slow corner, with the RAM macros as black boxes.
# Words: TOP FILELIST OUTDIR SDC THREADS LIB...  (macro libraries last)
lassign $argv top filelist outdir sdc threads
set libs [lrange $argv 5 end]

# File lists: one path a line, -f for nested lists, # and // comments
proc read_filelist {path} {
  set files {}
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim [regsub {(#|//).*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_filelist $nested]
    } else {
      lappend files $line
    }
  }
  close $fh
  return $files
}

file mkdir $outdir
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_design_rules -same_polarity
read_rtl -top $top -ignore_assertions {*}[read_filelist $filelist]
link_design $top
read_sdc $sdc
# Inner stages guide the equivalence check of the layout
if {[info exists ::env(SYNTH_STAGES_DIR)] && $::env(SYNTH_STAGES_DIR) ne ""} {
  synthesize -effort medium -goal balanced -stages $::env(SYNTH_STAGES_DIR)
} else {
  synthesize -effort medium -goal balanced
}
write_verilog $outdir/$top.v

set report [open $outdir/results.txt w]
puts $report [report_results]
close $report
report_results
report_estimate -path_count 4
report_cell_usage
report_memories
