# Equivalence of the access unit with a fault of the mutation table, small build
# {gold} and {gate} are filled in with the clean copy and the row's copy of the tree.

[gold]
read_verilog -I {gold}/rtl/include -I {gold}/rtl/cfg/small {gold}/rtl/lib/hb_sync.v {gold}/rtl/lib/hb_rst_sync.v {gold}/rtl/acc/hb_xing_tx.v {gold}/rtl/acc/hb_xing_rx.v {gold}/rtl/acc/hb_regs.v {gold}/rtl/acc/hb_tap.v {gold}/rtl/acc/hb_apb.v {gold}/rtl/acc/hb_acc.v
prep -top hb_acc

[gate]
read_verilog -I {gate}/rtl/include -I {gate}/rtl/cfg/small {gate}/rtl/lib/hb_sync.v {gate}/rtl/lib/hb_rst_sync.v {gate}/rtl/acc/hb_xing_tx.v {gate}/rtl/acc/hb_xing_rx.v {gate}/rtl/acc/hb_regs.v {gate}/rtl/acc/hb_tap.v {gate}/rtl/acc/hb_apb.v {gate}/rtl/acc/hb_acc.v
prep -top hb_acc

[strategy sat]
use sat
depth 5
