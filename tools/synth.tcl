# ARGUMENTS
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "argument not of the form key=value: $word"
  }
  set arg($key) $value
}
foreach key {root list sdc out top reset keep libs macro_libs dont_use threads} {
  if {![info exists arg($key)] || ([string trim $arg($key)] eq "" && $key ne "keep")} {
    error "missing argument $key"
  }
}
set flat [expr {[llength $arg(keep)] == 0}]
set out [file normalize $arg(out)]
set sdc [file normalize $arg(sdc)]
cd $arg(root)

# LIBRARIES
# The macro libraries are in ns and the cell libraries in ps. The first library read sets the
# unit, so the macros come last.
foreach lib [concat $arg(libs) $arg(macro_libs)] {
  if {![file isfile $lib]} {
    error "no such library: $lib"
  }
  read_liberty $lib
}
set_dont_use $arg(dont_use)
set_thread_count $arg(threads)

# Each macro library holds one cell of its own name
set macros {}
foreach lib $arg(macro_libs) {
  set name [file rootname [file tail $lib]]
  if {[llength [get_lib_cells -quiet $name/$name]] != 1} {
    error "$lib: no cell $name"
  }
  lappend macros $name
}

# FILE LIST
# A simulation model of a macro is left out, so that the macro stays a cell of its library.
proc is_macro_model {path} {
  global macros
  set fh [open $path]
  set text [read $fh]
  close $fh
  set names [regexp -all -inline -line {^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)} $text]
  set found 0
  set others 0
  foreach {line name} $names {
    if {$name in $macros} {
      incr found
    } else {
      incr others
    }
  }
  if {$found > 0 && $others > 0} {
    error "$path: a macro model beside other modules"
  }
  return [expr {$found > 0}]
}

# The reader takes no file lists, so nested lists, include folders, parameters and sources
# are picked out here.
proc read_list {path} {
  global sources includes params
  set fh [open $path]
  set text [read $fh]
  close $fh
  regsub -all -line {//.*$} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i]
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {^-G([A-Za-z_][A-Za-z0-9_]*=.+)$} $word -> param]} {
      lappend params $param
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "$path: option not understood: $word"
    } else {
      if {![file isfile $word]} {
        error "$path: no such source: $word"
      }
      if {[is_macro_model $word]} {
        puts "macro model left out: $word"
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set params {}
read_list $arg(list)
if {[llength $sources] == 0} {
  error "$arg(list): no sources"
}

# DESIGN
set read_args [list -top $arg(top) -language 1364-2005]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# Kept units name every cell after its unit in the reports. A flat build keeps only the
# register names, with the same separators.
if {$flat} {
  set_flatten_separator /
} else {
  set_keep_hierarchy -in_place {*}$arg(keep)
}
set_design_rules -same_polarity
set_reset_inputs $arg(reset)
read_sdc $sdc

synthesize
write_netlist $out/$arg(top).v

# REPORTS
proc section {file title} {
  set fh [open $file a]
  puts $fh "\n== $title"
  close $fh
}

proc cells_of {pattern} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    error "no cells match $pattern"
  }
  return $cells
}

# Cells of a level itself, without those of the modules below it
proc own_cells_of {prefix pattern} {
  set cells {}
  foreach cell [cells_of $pattern] {
    set name [string map {\\ ""} [get_full_name $cell]]
    if {[regexp "^${prefix}\[^/\]*\$" $name]} {
      lappend cells $cell
    }
  }
  return $cells
}

report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 500 -digits 1 > $out/worst.rpt
report_checks -slack_max 0 -format end -path_count 100000000 -digits 1 > $out/failing.rpt

# Macro instances and their cells, by which the summary finds paths at macro pins
set macro_cells [get_cells -hierarchical -quiet -filter "is_macro == true" *]
set fh [open $out/macros.txt w]
foreach cell $macro_cells {
  puts $fh "[string map {\\ ""} [get_full_name $cell]] [get_property $cell ref_name]"
}
close $fh

# Worst path through each unit and worst path ending in it
proc report_units {file} {
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  file delete $file
  foreach {unit cells} [list \
      chain [cells_of {u_chain/*}] \
      rdarb [cells_of {g_lane[*].u_lane/u_rdarb/*}] \
      wrbuf [cells_of {g_lane[*].u_lane/u_wrbuf/*}] \
      bank [cells_of {g_lane[*].u_lane/g_bank[*].u_bank/*}] \
      lane [own_cells_of {g_lane\[[0-9]+\]\.u_lane/} {g_lane[*].u_lane/*}] \
      top [own_cells_of {} {*}]] {
    set ends {}
    foreach cell $cells {
      if {[dict exists $registers [get_full_name $cell]]} {
        lappend ends $cell
      }
    }
    section $file "$unit through [llength $cells] cells"
    if {[llength $cells] > 0} {
      report_checks -through $cells -digits 1 >> $file
    }
    section $file "$unit ending [llength $ends] registers"
    if {[llength $ends] > 0} {
      report_checks -to $ends -digits 1 >> $file
    }
  }
}

if {!$flat} {
  report_units $out/units.rpt
}

# Worst path of each kind
set inputs [delete_from_list [all_inputs] [get_ports "clk $arg(reset)"]]
set outputs [all_outputs]
set reg_starts [all_registers -clock_pins]
set reg_ends [all_registers -data_pins]
set file $out/kinds.rpt
file delete $file
foreach {kind from to} [list \
    in_to_out $inputs $outputs \
    in_to_reg $inputs $reg_ends \
    reg_to_out $reg_starts $outputs \
    reg_to_reg $reg_starts $reg_ends] {
  section $file $kind
  report_checks -from $from -to $to -digits 1 >> $file
}

# Paths named in the port budgets
proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    set found [get_ports -quiet $pattern]
    if {[llength $found] == 0} {
      error "no port matches $pattern"
    }
    set ports [concat $ports $found]
  }
  return $ports
}

# A ready port is timed from every start, because a buffered port may take its ready from flops.
set file $out/ports.rpt
file delete $file
foreach name {read_ready write_ready load_ready} port {s_rd_ready s_wr_ready s_ld_ready} {
  section $file $name
  report_checks -to [ports_of $port] -digits 1 >> $file
}
section $file write_inputs
set write_inputs [ports_of {s_wr_valid s_wr_tag s_wr_group s_wr_elem_en s_wr_last}]
report_checks -from $write_inputs -digits 1 >> $file
section $file write_queue
report_checks -to [cells_of {g_lane[*].u_lane/u_wrbuf/wq_*}] -digits 1 >> $file
section $file head_to_buffer
report_checks -from [cells_of {u_chain/head_reg*}] -to [cells_of {g_lane[*].u_lane/u_wrbuf/*_reg*}] \
  -digits 1 >> $file

# SPECULATION AND BANK PATHS
# Units that are not kept are joined to their parent with a dot, and some names are escaped,
# so registers are picked by their full names. The clocked macros count as registers here.
set register_cells [dict create]
foreach cell [all_registers -cells] {
  dict set register_cells [string map {\\ ""} [get_full_name $cell]] $cell
}
proc registers_matching {pattern} {
  global register_cells
  set found {}
  dict for {name cell} $register_cells {
    if {[regexp $pattern $name]} {
      lappend found $cell
    }
  }
  if {[llength $found] == 0} {
    error "no register matches $pattern"
  }
  return $found
}
set lane_registers [registers_matching {^g_lane\[[0-9]+\]\.u_lane/}]
set undo_registers [registers_matching {^g_lane\[[0-9]+\]\.u_lane/u_undo[./]}]
set bank_registers [registers_matching {^g_lane\[[0-9]+\]\.u_lane/g_bank\[[0-9]+\]\.u_bank/}]
set spec_registers [registers_matching {^u_chain/u_spec[./](kill|cmt)_[a-z_]+_reg}]
set chain_registers [registers_matching {^u_chain/}]
set buffer_registers [registers_matching {^g_lane\[[0-9]+\]\.u_lane/u_wrbuf/tb_[a-z_]+_reg}]
section $file chain_to_buffer
report_checks -from $chain_registers -to $buffer_registers -digits 1 >> $file
section $file load_to_buffer
report_checks -from [ports_of {s_ld_valid s_ld_tag s_ld_group s_ld_elem_en s_ld_last}] \
  -to $buffer_registers -digits 1 >> $file
section $file kill_commit
report_checks -from $spec_registers -to $lane_registers -digits 1 >> $file
section $file undo_in
report_checks -to $undo_registers -digits 1 >> $file
section $file undo_out
report_checks -from $undo_registers -digits 1 >> $file
section $file bank_in
report_checks -to $bank_registers -digits 1 >> $file
section $file bank_out
report_checks -from $bank_registers -digits 1 >> $file

# MACRO PATHS
section $file "macro_read from [llength $macro_cells] macros"
if {[llength $macro_cells] > 0} {
  report_checks -from $macro_cells -digits 1 >> $file
}
section $file "macro_write into [llength $macro_cells] macros"
if {[llength $macro_cells] > 0} {
  report_checks -to $macro_cells -digits 1 >> $file
}

# CROSS-LANE PATHS
# The operand lookup, the RAW query of the candidate words and the read-port wait counts reach
# the cross-lane port without a flop between the units, so each gets its own report.
set xlane_registers [registers_matching {^u_xlane[./]}]
set xlane_inputs [ports_of {s_xl_valid s_xl_tag s_xl_opnd s_xl_index s_xl_last}]
section $file cross_lane_ready
report_checks -to [ports_of s_xl_ready] -digits 1 >> $file
section $file cross_lane_query
report_checks -from [registers_matching {^u_xlane[./](up|down)_word_reg}] \
  -to [ports_of s_xl_ready] -digits 1 >> $file
section $file cross_lane_decode
report_checks -from $xlane_inputs -to $xlane_registers -digits 1 >> $file
section $file cross_lane_waits
report_checks -to [registers_matching {^u_xlane[./](wait|urgent_in)_reg}] -digits 1 >> $file
section $file cross_lane_written
report_checks -to [registers_matching {^u_chain[./]op_written_prev_reg}] -digits 1 >> $file
