# Pair of fuse controllers that compares every flop but one, for a reset-value fault
# Arguments: the clean hb_fuse.v, the faulty register and the state that reads it

lassign $argv source register read_state

# Encoding of the reading state, from the clean source
set handle [open $source]
set text [read $handle]
close $handle
if {![regexp "localparam \\\[4:0\\\] $read_state = 5'd(\\d+);" $text -> state_value]} {
  error "no state $read_state in $source"
}

yosys proc hb_fuse_gold hb_fuse_gate
foreach side {gold gate} {
  yosys select -assert-count 1 "hb_fuse_$side/w:$register" %ci1 "hb_fuse_$side/t:\$adff" %i
}

# Every other flop becomes an output that the miter compares
foreach side {gold gate} {
  yosys expose -dff "hb_fuse_$side/w:*" "hb_fuse_$side/w:$register" %d
}
yosys miter -equiv -flatten hb_fuse_gold hb_fuse_gate fv_fuse_pair

yosys chparam -set READ_STATE $state_value fv_fuse_miter
yosys hierarchy -top fv_fuse_miter
yosys proc
yosys flatten
yosys cd fv_fuse_miter
foreach wire [list pair.gold.fuse_state_q pair.gold.$register pair.gate.$register] {
  yosys select -assert-count 1 "w:$wire"
}
yosys connect -nomap -set gold_state "\\pair.gold.fuse_state_q"
yosys connect -nomap -set gold_register "\\pair.gold.$register"
yosys connect -nomap -set gate_register "\\pair.gate.$register"
yosys cd
