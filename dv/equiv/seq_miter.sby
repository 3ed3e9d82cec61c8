# Reset value of the sequencer's window read register, clean against faulty, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.
#
# Valid for a fault in the reset value of seq_win_param_data_s1 alone, which the first check
# confirms. The register drives only the window read data, through the output multiplexer,
# and the next checks fail if it ever reaches a flop, a submodule or another output. The
# faulty copy then takes the other inputs of the multiplexer and the parameter table from
# the clean copy, because no path from the register leads to them.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/seq/hb_seq.v {gold}/rtl/seq/hb_seq_lanes.v {gold}/rtl/seq/hb_seq_rom.v {gold}/rtl/lib/hb_ram_flop.v
rename hb_seq hb_seq_gold
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/seq/hb_seq.v
rename hb_seq hb_seq_gate
read_verilog -sv -I {gold}/rtl/include -I {gold}/rtl/cfg/small fv_seq_miter.sv
prep -top fv_seq_miter

# The copies may differ in the register's reset value only
design -save miter
setparam -set ARST_VALUE 32'b0 hb_seq_gold/w:seq_win_param_data_s1 %ci1 hb_seq_gold/t:$adff %i
setparam -set ARST_VALUE 32'b0 hb_seq_gate/w:seq_win_param_data_s1 %ci1 hb_seq_gate/t:$adff %i
async2sync hb_seq_gold hb_seq_gate
equiv_make hb_seq_gold hb_seq_gate premise
equiv_struct premise
equiv_simple premise
equiv_status -assert premise
design -load miter

# Fan-out of the register
select -set fanout hb_seq_gate/w:seq_win_param_data_s1 %co*
select -assert-none @fanout hb_seq_gate/o:* %i hb_seq_gate/o:seq_win_rdata %d
select -assert-none hb_seq_gate/t:$*dff* hb_seq_gate/t:$*latch* %u hb_seq_gate/t:$mem* %u hb_seq_gate/t:hb_* %u @fanout %i hb_seq_gate/w:seq_win_param_data_s1 %ci1 %d
select -assert-none @fanout hb_seq_gate/w:seq_win_prog_s1 hb_seq_gate/w:seq_win_written_s1 hb_seq_gate/w:seq_win_half_s1 hb_seq_gate/w:seq_win_param_s1 hb_seq_gate/w:seq_store_win_rdata hb_seq_gate/w:seq_param_q %u %u %u %u %u %i

# Shared signals
flatten
cd fv_seq_miter
connect -nomap -set \gate.seq_win_prog_s1 \gold.seq_win_prog_s1
connect -nomap -set \gate.seq_win_written_s1 \gold.seq_win_written_s1
connect -nomap -set \gate.seq_win_half_s1 \gold.seq_win_half_s1
connect -nomap -set \gate.seq_win_param_s1 \gold.seq_win_param_s1
connect -nomap -set \gate.seq_store_win_rdata \gold.seq_store_win_rdata
connect -nomap -set \gate.seq_param_q \gold.seq_param_q
cd

[files]
{gold}/dv/equiv/fv_seq_miter.sv
