# SIGN-OFF FIGURES
# Written after the final extraction, one line each, for the sign-off script.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $signoff_file "slack $corner $check none"
    } else {
      puts $signoff_file [format "slack %s %s %.1f" $corner $check \
        [get_property [lindex $paths 0] slack]]
    }
  }
}

# Signal nets with two or more pins, and those of them without wires
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "nets $nets"
puts $signoff_file "unrouted $unrouted"

# Instances other than fillers, taps and decaps
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $signoff_file "cells $cells"

# Violations that the router's own check finds on the final layout
set drc_file $::env(REPORTS_DIR)/6_drc.rpt
file delete $drc_file
drt::check_drc -output_file $drc_file
set violations 0
set text_lines 0
set drc [open $drc_file]
foreach line [split [read $drc] \n] {
  if {[string trim $line] ne ""} {
    incr text_lines
  }
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $drc

# A report with text but no violation line is not understood, and is not taken as clean.
if {$text_lines > 0 && $violations == 0} {
  puts $signoff_file "drc unparsed"
} else {
  puts $signoff_file "drc $violations"
}
close $signoff_file
