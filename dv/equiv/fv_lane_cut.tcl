# Reset value of lane_bc_iter_s0, clean against faulty, in every lane of the small build

set lanes {0 1 2 3 4 5 6 7}

# Registers that the register reaches within a cycle and the proof compares, with the
# partner's row and word on the two-port lanes
set compared {u_agen.agen_row_s1 row_s1 u_dgen.dgen_data_s1 data_s1}
set two_port_lanes {4 5}
set partner {u_agen.g_partner.agen_prow_s1 prow_s1 u_port.g_two.u_pdgen.dgen_data_s1 pdata_s1}

# On a two-port lane the register also reaches the address generator's decision whether a
# pair's secondary access happens, which decides whether the slot reads and so reaches most
# of the lane. The proof compares that decision too, and the cone is checked with the
# decision of the faulty copy taken from the clean one, so that the decision is the only
# further way out of the cone.
set decision {u_agen.pair_second second}

# Signals of a lane that the register never reaches within a cycle
set shared {
  lane_bc_amode_s0 lane_bc_dir_s0 lane_bc_has_below_s0 lane_bc_has_above_s0 lane_bc_bg_s0
  lane_bc_pair_s0 u_agen.agen_row_count u_agen.agen_col_count u_agen.op_slot u_agen.issue_cw
  u_agen.op_inv u_agen.op_pol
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
  set two_port [expr {[lsearch -exact $two_port_lanes $lane] >= 0}]
  set lane_compared $compared
  if {$two_port} {
    set lane_compared [concat $compared $partner]
    yosys design -save uncut
    yosys cd fv_lane_miter
    yosys connect -nomap -set "\\$gate.[lindex $decision 0]" "\\$gold.[lindex $decision 0]"
  }

  # What the register reaches within a cycle
  set reached "w:$gate.lane_bc_iter_s0"
  foreach {signal name} $lane_compared {
    append reached " w:$gate.$signal %u"
  }
  yosys select -assert-count [expr {[llength $lane_compared] / 2 + 1}] {*}$reached
  yosys select -set cone "w:$gate.lane_bc_iter_s0" {%co*:-$adff}
  yosys select -assert-none @cone {t:$*dff*} {t:$*latch*} %u {t:$mem*} %u %i
  yosys select -assert-none @cone %co1 {t:$adff} %i {*}$reached %ci1 %d
  foreach port $outputs {
    yosys select -assert-count 1 "w:$gate.$port"
    yosys select -assert-none @cone "w:$gate.$port" %i
  }
  foreach signal $shared {
    yosys select -assert-count 1 "w:$gate.$signal"
    yosys select -assert-none @cone "w:$gate.$signal" %i
  }
  if {$two_port} {
    yosys design -load uncut
    yosys cd fv_lane_miter
    lappend lane_compared {*}$decision
  }

  # Shared signals and the compared registers
  foreach signal $shared {
    yosys connect -nomap -set "\\$gate.$signal" "\\$gold.$signal"
  }
  foreach {signal name} $lane_compared {
    yosys connect -nomap -set "\\lane$lane.gold_$name" "\\$gold.$signal"
    yosys connect -nomap -set "\\lane$lane.gate_$name" "\\$gate.$signal"
  }
}
yosys cd
