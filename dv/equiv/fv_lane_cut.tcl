# Reset value of lane_bc_iter_s0, clean against faulty, in every lane of the small build

set lanes {0 1 2 3 4 5 6 7}

# Signals of a lane that the register never reaches within a cycle
set shared {
  lane_bc_amode_s0 lane_bc_dir_s0 lane_bc_has_below_s0 lane_bc_has_above_s0 lane_bc_bg_s0
  u_agen.agen_row_count u_agen.agen_col_count u_agen.op_slot u_agen.issue_cw u_agen.op_inv
}

proc lane_module {side lane} {
  return [format {$paramod\hb_lane_%s\LANE=s32'%032b} $side $lane]
}

# The copies may differ in the register's reset value only
yosys design -save miter
yosys setparam -set ARST_VALUE 16'b0 {$paramod\hb_lane_*/w:lane_bc_iter_s0} %ci1 {$paramod\hb_lane_*/t:$adff} %i
yosys async2sync {$paramod\hb_lane_*}
foreach lane $lanes {
  yosys equiv_make [lane_module gold $lane] [lane_module gate $lane] premise
  yosys equiv_struct premise
  yosys equiv_simple premise
  yosys equiv_status -assert premise
  yosys delete premise
}
yosys design -load miter

set outputs {}
foreach line [split [yosys tee -q -s result.string select -list "[lane_module gate 0]/o:*"] "\n"] {
  if {[regexp {/([^/]+)$} [string trim $line] -> port]} {
    lappend outputs $port
  }
}
if {[llength $outputs] < 10} {
  error "found only [llength $outputs] outputs of the lane"
}

yosys flatten
yosys cd fv_lane_miter
foreach lane $lanes {
  set gate "lane$lane.gate"
  set gold "lane$lane.gold"

  # What the register reaches within a cycle
  yosys select -assert-count 3 "w:$gate.lane_bc_iter_s0" "w:$gate.u_agen.agen_row_s1" %u "w:$gate.u_dgen.dgen_data_s1" %u
  yosys select -set cone "w:$gate.lane_bc_iter_s0" {%co*:-$adff}
  yosys select -assert-none @cone {t:$*dff*} {t:$*latch*} %u {t:$mem*} %u %i
  yosys select -assert-none @cone %co1 {t:$adff} %i "w:$gate.lane_bc_iter_s0" "w:$gate.u_agen.agen_row_s1" %u "w:$gate.u_dgen.dgen_data_s1" %u %ci1 %d
  foreach port $outputs {
    yosys select -assert-count 1 "w:$gate.$port"
    yosys select -assert-none @cone "w:$gate.$port" %i
  }
  foreach signal $shared {
    yosys select -assert-count 1 "w:$gate.$signal"
    yosys select -assert-none @cone "w:$gate.$signal" %i
  }

  # Shared signals and the compared registers
  foreach signal $shared {
    yosys connect -nomap -set "\\$gate.$signal" "\\$gold.$signal"
  }
  yosys connect -nomap -set "\\lane$lane.gold_row_s1" "\\$gold.u_agen.agen_row_s1"
  yosys connect -nomap -set "\\lane$lane.gate_row_s1" "\\$gate.u_agen.agen_row_s1"
  yosys connect -nomap -set "\\lane$lane.gold_data_s1" "\\$gold.u_dgen.dgen_data_s1"
  yosys connect -nomap -set "\\lane$lane.gate_data_s1" "\\$gate.u_dgen.dgen_data_s1"
}
yosys cd
