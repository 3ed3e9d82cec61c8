# gatesyn tools/synth.tcl TOP FILELIST SDC LIBERTY LEFS DONT_USE OUTDIR THREADS [STAGES_DIR]

lassign $argv top file_list sdc_file liberty lef_files dont_use out_dir threads stages_dir

# File list
proc read_file_list {path} {
  set sources {}
  set includes {}
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {[string match "-f *" $line]} {
      lassign [read_file_list [string trim [string range $line 3 end]]] nested_sources nested_includes
      lappend sources {*}$nested_sources
      lappend includes {*}$nested_includes
    } else {
      lappend sources $line
    }
  }
  return [list $sources $includes]
}

lassign [read_file_list $file_list] sources includes
if {[llength $sources] == 0} {
  puts stderr "synth: $file_list names no source"
  exit 1
}

# Libraries
read_liberty $liberty
read_lef {*}$lef_files
set_dont_use $dont_use

# Design
set rtl_args [list -top $top -language 1364-2005]
foreach dir $includes {
  lappend rtl_args -include $dir
}
read_rtl {*}$rtl_args {*}$sources

set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc_file

# A netlist for layout gets tie cells in place of constants, and its stage files guide
# the equivalence check of the routed netlist.
if {$stages_dir ne ""} {
  set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO} -per_port
  file mkdir $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
set clock_names {}
foreach clock [all_clocks] {
  set clock_name [get_name $clock]
  lappend clock_names $clock_name
  report_checks -to $clock -path_count 10 > $out_dir/setup_$clock_name.txt
}

# Paths from one clock to another, which only the crossing bounds of the SDC time
foreach launch $clock_names {
  foreach capture $clock_names {
    if {$launch ne $capture} {
      report_checks -from [get_clocks $launch] -to [get_clocks $capture] -path_count 10 \
        > $out_dir/crossing_${launch}_$capture.txt
    }
  }
}
write_netlist $out_dir/$top.v

# Summary
proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

if {![regexp -line {^cells ([0-9]+)$} [read_text $out_dir/results.txt] -> cell_count]} {
  puts stderr "synth: no cell count in $out_dir/results.txt"
  exit 1
}
set summary [list "cells $cell_count"]
foreach clock_name $clock_names {
  set text [read_text $out_dir/setup_$clock_name.txt]
  if {[regexp -line {^Endpoint (\S+), slack (-?[0-9.]+)} $text -> endpoint slack]} {
    lappend summary "worst setup slack $clock_name $slack ns at $endpoint"
  } elseif {[string match "*no path is found*" $text]} {
    lappend summary "worst setup slack $clock_name none, no timed path"
  } else {
    puts stderr "synth: cannot read the worst path of $clock_name"
    exit 1
  }
}
foreach launch $clock_names {
  foreach capture $clock_names {
    if {$launch eq $capture} {
      continue
    }
    set text [read_text $out_dir/crossing_${launch}_$capture.txt]
    if {[regexp -line {^Endpoint (\S+), slack (-?[0-9.]+)} $text -> endpoint slack]} {
      lappend summary "worst crossing slack $launch $capture $slack ns at $endpoint"
    } elseif {![string match "*no path is found*" $text]} {
      puts stderr "synth: cannot read the worst crossing path from $launch to $capture"
      exit 1
    }
  }
}
set handle [open $out_dir/summary.txt w]
puts $handle [join $summary "\n"]
close $handle
