# Reset value of the sequencer's pair field register, clean against faulty, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# Valid for a fault in the reset value of seq_el_pair_s2 alone, which the first check
# confirms. Within a cycle the register reaches only its own hold multiplexer and the
# broadcast pair register, which loads it at an issue, and the next checks fail if it
# reaches anything else. The faulty copy then takes the issue, the fetch and the fetched
# element from the clean copy, and the proof shows the broadcast pair fields equal from
# reset on.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/seq/hb_seq.v {gold}/rtl/seq/hb_seq_lanes.v {gold}/rtl/seq/hb_seq_rom.v {gold}/rtl/lib/hb_ram_flop.v
rename hb_seq hb_seq_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/seq/hb_seq.v
rename hb_seq hb_seq_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_seq_pair_miter.sv
prep -top fv_seq_pair_miter

# The copies may differ in the register's reset value only
design -save miter
setparam -set ARST_VALUE 5'b0 hb_seq_gold/w:seq_el_pair_s2 %ci1 hb_seq_gold/t:$adff* %i
setparam -set ARST_VALUE 5'b0 hb_seq_gate/w:seq_el_pair_s2 %ci1 hb_seq_gate/t:$adff* %i
async2sync hb_seq_gold hb_seq_gate
equiv_make hb_seq_gold hb_seq_gate premise
equiv_struct premise
equiv_simple premise
equiv_status -assert premise
design -load miter

# Fan-out of the register within a cycle
select -assert-none hb_seq_gate/w:seq_el_pair_s2 hb_seq_gate/o:* %i
select -set reach hb_seq_gate/w:seq_el_pair_s2 %co1 hb_seq_gate/c:* %i
select -assert-count 2 @reach hb_seq_gate/t:$mux %i
select -assert-count 2 @reach
select -assert-none @reach %co1 hb_seq_gate/o:* %i
select -set next @reach %co1 %co1 hb_seq_gate/c:* %i @reach %d
select -assert-count 2 @next
select -assert-count 2 @next hb_seq_gate/t:$adff %i
select -assert-none @next hb_seq_gate/w:seq_el_pair_s2 hb_seq_gate/w:seq_bc_pair_q %u %ci1 %d

# Shared signals
flatten
cd fv_seq_pair_miter
connect -nomap -set \gate.seq_issue \gold.seq_issue
connect -nomap -set \gate.seq_fetch_valid_s1 \gold.seq_fetch_valid_s1
connect -nomap -set \gate.seq_elem_s1 \gold.seq_elem_s1
cd

[files]
{gold}/dv/equiv/fv_seq_pair_miter.sv
