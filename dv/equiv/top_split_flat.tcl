# hb_top flattened whole, against the flattened hb_top of the RTL before the split
#
# yosys -c dv/equiv/top_split_flat.tcl, with HB_BUILD (small, large8 or large), HB_GOLD (a
# tree that holds the rtl/ of the old revision) and HB_GATE (this tree). top_split.sh sets
# them for its ":flat" steps.
#
# After flattening, everything in hb_engine and hb_repair carries the prefix u_engine. or
# u_repair., so we strip it on the gate side and the registers meet their old names. A name
# that the top already has is left alone, because it is the net that the stripped port drives.
# The asynchronous resets are turned into synchronous ones on both sides alike, as in the
# mutation miters.

set build $::env(HB_BUILD)

proc read_side {root} {
  global build
  set files {}
  set handle [open $root/rtl/common.f]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $root/$line
    }
  }
  close $handle
  yosys read_slang -I $root/rtl/include -I $root/rtl/cfg/$build {*}$files --top hb_top
  yosys hierarchy -top hb_top
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys memory -nomap
  yosys memory_map
  yosys opt_clean
  yosys async2sync
}

# Both sides, flattened
read_side $::env(HB_GOLD)
yosys rename hb_top hb_top_gold
yosys design -stash gold
read_side $::env(HB_GATE)
yosys rename hb_top hb_top_gate

# Old names on the gate side
set list [file join [file dirname $::env(HB_GOLD)] gate_names.txt]
yosys cd hb_top_gate
yosys tee -q -o $list select -list w:u_engine.* w:u_repair.* c:u_engine.* c:u_repair.*
set handle [open $list]
set items [split [read $handle] "\n"]
close $handle
set renamed 0
set kept 0
foreach item $items {
  set item [string trim $item]
  if {$item eq ""} {
    continue
  }
  set old [string range $item [expr {[string first / $item] + 1}] end]
  regsub {^(u_engine|u_repair)\.} $old {} new
  if {[catch {yosys rename $old $new}]} {
    incr kept
  } else {
    incr renamed
  }
}
yosys cd ..
puts "top split flat $build: $renamed names stripped, $kept left as the top has them"
if {$renamed == 0} {
  error "top split flat $build: no name carried the prefix of hb_engine or hb_repair"
}

# Proof
yosys design -copy-from gold -as hb_top_gold hb_top_gold
yosys equiv_make hb_top_gold hb_top_gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
