# Hillsboro-MBIST timing constraints

# Clocks
set clk_period 12.5
set tck_period 50.0
set pclk_period 12.5

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]
create_clock -name pclk -period $pclk_period [get_ports pclk]

set_clock_uncertainty 0.25 [get_clocks {clk pclk}]
set_clock_uncertainty 0.5 [get_clocks tck]

# Port budgets
set io_share 0.25
set clk_io [expr {$clk_period * $io_share}]
set tck_io [expr {$tck_period * $io_share}]
set pclk_io [expr {$pclk_period * $io_share}]

# SRAM read data leaves the macro about half a period after clk at the slow corner, so
# mem_rdata gets a larger input delay than the other memory pins.
set mem_rdata_delay [expr {$clk_period * 0.5}]

# Early arrival and receiver hold
# The fastest SRAM macro of the kit at the fast corner (RM_IHPSG13_1P_512x8_c3_bm_bist)
# gives read data 1.78 ns after its clock at the earliest. The macros' largest hold there
# is 0.64 ns on the address and 0.49 ns on the enables, data and mask. Receivers outside
# the memories are taken as the kit's flops, whose largest D hold at the fast corner is
# 0.16 ns. The sign-off report checks the memory pins at the slow corner again with the
# macros' slow-corner hold, because one constraint file serves both corners.
set mem_rdata_min 1.75
set mem_addr_hold 0.65
set mem_data_hold 0.5
set flop_hold 0.2

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# BIST domain inputs
# Reset, straps, functional masters, grants, the chain's end and the fuse macro have no
# known clock-to-output, so they may change right at the clock edge.
set bist_inputs [get_ports {rst_n por_en por_repair_en fn_ce* fn_we* fn_addr* fn_waddr* \
  fn_wdata* fn_bmask* own_gnt* rep_sdo* fuse_rdata* fuse_busy}]
set_input_delay -max $clk_io -clock clk $bist_inputs
set_input_delay -min 0.0 -clock clk $bist_inputs
# The memories drive no earlier than their own clock-to-output
set_input_delay -max $mem_rdata_delay -clock clk [get_ports mem_rdata*]
set_input_delay -min $mem_rdata_min -clock clk [get_ports mem_rdata*]

# BIST domain outputs
# The memory pins must hold past the macros' hold time
set mem_addr_outputs [get_ports {mem_addr* mem_waddr*}]
set mem_data_outputs [get_ports {mem_ce* mem_we* mem_wdata* mem_bmask*}]
set_output_delay -max $clk_io -clock clk $mem_addr_outputs
set_output_delay -max $clk_io -clock clk $mem_data_outputs
set_output_delay -min [expr {-$mem_addr_hold}] -clock clk $mem_addr_outputs
set_output_delay -min [expr {-$mem_data_hold}] -clock clk $mem_data_outputs
# Masters, the repair chain and the fuse macro capture in flops
set flop_outputs [get_ports {ready ready_pass irq alarm fn_rdata* own_req* own_intact* \
  rep_shift rep_update rep_capture rep_sdi* fuse_addr* fuse_rd fuse_pgm fuse_pgm_bit*}]
set_output_delay -max $clk_io -clock clk $flop_outputs
set_output_delay -min [expr {-$flop_hold}] -clock clk $flop_outputs

# TAP
# The test controller's timing is not known, so its inputs may change at the edge and tdo
# goes to a flop.
set_input_delay -max $tck_io -clock tck [get_ports {trst_n tms tdi}]
set_input_delay -min 0.0 -clock tck [get_ports {trst_n tms tdi}]
set_output_delay -max $tck_io -clock tck [get_ports {tdo tdo_en}]
set_output_delay -min [expr {-$flop_hold}] -clock tck [get_ports {tdo tdo_en}]

# APB
# The bus master's timing is not known, so its inputs may change at the edge and it
# captures in flops.
set apb_inputs [get_ports {presetn psel penable pwrite paddr* pprot* pstrb* pwdata*}]
set_input_delay -max $pclk_io -clock pclk $apb_inputs
set_input_delay -min 0.0 -clock pclk $apb_inputs
set_output_delay -max $pclk_io -clock pclk [get_ports {prdata* pready pslverr}]
set_output_delay -min [expr {-$flop_hold}] -clock pclk [get_ports {prdata* pready pslverr}]

# Clock crossings
# The domains meet only in the four-phase crossings of hb_acc. We set no clock groups,
# because a group would also cut the bounds on the payload and response buses. The
# receiver latches the payload two clk edges after the request reaches its synchronizer,
# and the sender reads the response one of its own cycles after the synchronized
# acknowledge, so each bus must settle within one period of the capturing clock.
set_max_delay -ignore_clock_latency $clk_period \
  -from [get_cells u_acc.u_tap_tx.tx_payload_q*] -to [get_cells u_acc.u_tap_rx.rx_payload_q*]
set_max_delay -ignore_clock_latency $clk_period \
  -from [get_cells u_acc.u_apb_tx.tx_payload_q*] -to [get_cells u_acc.u_apb_rx.rx_payload_q*]
set_max_delay -ignore_clock_latency $tck_period \
  -from [get_cells u_acc.u_tap_rx.rx_response_q*] -to [get_clocks tck]
set_max_delay -ignore_clock_latency $pclk_period \
  -from [get_cells u_acc.u_apb_rx.rx_response_q*] -to [get_clocks pclk]

# The handshake bits and the far reset enter through synchronizers, whose inputs are
# left untimed, and no hold check is made between the domains.
set_false_path -setup -to [get_cells {u_acc.*.u_*_sync.sync_meta_s1* u_acc.*.u_far_rst_sync.*}]
set_false_path -setup -from [get_ports rst_n] -to [get_clocks {tck pclk}]
foreach launch {clk tck pclk} {
  foreach capture {clk tck pclk} {
    if {$launch ne $capture} {
      set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
    }
  }
}
