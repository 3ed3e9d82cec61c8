# Sign-off figures of a routed build, run by the flow's "run" target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out_dir $::env(PNR_REPORT_DIR)
set summary [open $out_dir/signoff.txt w]

# Port constraints
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $out_dir/check_setup.txt
write_sdc $out_dir/constraints.sdc

# Worst slack per corner and clock
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {kind delay} {setup max hold min} {
      set report $out_dir/${kind}_${corner}_${name}.txt
      report_checks -path_delay $delay -corner $corner -to $clock -group_path_count 10 \
        -format full_clock_expanded -fields {slew cap fanout} > $report
      puts $summary "report $kind $corner $name $report"
    }
  }
}

# Port paths per corner and clock, inputs to registers and registers to outputs
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {kind delay} {setup max hold min} {
      set report $out_dir/${kind}_${corner}_${name}_in.txt
      report_checks -path_delay $delay -corner $corner -from $inputs -to $clock \
        -group_path_count 10 -fields {slew cap fanout} > $report
      puts $summary "report $kind $corner ${name}_in $report"
      set report $out_dir/${kind}_${corner}_${name}_out.txt
      report_checks -path_delay $delay -corner $corner -from $clock -to $outputs \
        -group_path_count 10 -fields {slew cap fanout} > $report
      puts $summary "report $kind $corner ${name}_out $report"
    }
  }
}

# Crossing bounds per corner, between every pair of clocks
foreach corner $::env(CORNERS) {
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if {$launch eq $capture} {
        continue
      }
      set name [get_name $launch]_[get_name $capture]
      set report $out_dir/crossing_${corner}_$name.txt
      report_checks -path_delay max -corner $corner -from $launch -to $capture \
        -group_path_count 10 -fields {slew cap fanout} > $report
      puts $summary "report crossing $corner $name $report"
    }
  }
}

# Memory pins at the slow corner with the macros' own hold there, the largest of the kit's
# SRAMs: 1.38 ns on the address and 1.25 ns on the enables, data and mask. The constraint
# file holds the fast corner's values, which are the ones that hold repair must meet.
set_output_delay -min -1.4 -clock clk [get_ports {mem_addr* mem_waddr*}]
set_output_delay -min -1.25 -clock clk [get_ports {mem_ce* mem_we* mem_wdata* mem_bmask*}]
set report $out_dir/hold_slow_clk_mem.txt
report_checks -path_delay min -corner slow -to [get_ports {mem_ce* mem_we* mem_addr* mem_waddr* \
  mem_wdata* mem_bmask*}] -group_path_count 10 -fields {slew cap fanout} > $report
puts $summary "report hold slow clk_mem $report"

# Area and cells
set block [ord::get_db_block]
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts $summary "cells $cell_count"
puts $summary [format "cell_area %.1f" [expr {$cell_area / double($dbu * $dbu)}]]
puts $summary [format "die %.1f %.1f" [expr {[$die dx] / double($dbu)}] \
  [expr {[$die dy] / double($dbu)}]]

# Unrouted signal nets
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

# Design rules after routing
drt::check_drc -output_file $out_dir/drc.rpt
puts $summary "drc_report $out_dir/drc.rpt"
close $summary
