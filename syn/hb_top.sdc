# Hillsboro-MBIST timing constraints

# Clocks
set clk_period 12.5
set tck_period 50.0
set pclk_period 12.5

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# Only the crossing layer joins the domains, through synchronizers and a four-phase
# handshake, so no path between them is timed.
set_clock_groups -asynchronous -group {clk} -group {tck} -group {pclk}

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

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# BIST domain inputs
set_input_delay $clk_io -clock clk [get_ports {rst_n por_en por_repair_en}]
set_input_delay $clk_io -clock clk [get_ports {fn_ce* fn_we* fn_addr* fn_waddr* fn_wdata* fn_bmask*}]
set_input_delay $mem_rdata_delay -clock clk [get_ports mem_rdata*]
set_input_delay $clk_io -clock clk [get_ports {own_gnt* rep_sdo* fuse_rdata* fuse_busy}]

# BIST domain outputs
set_output_delay $clk_io -clock clk [get_ports {ready ready_pass irq alarm}]
set_output_delay $clk_io -clock clk [get_ports fn_rdata*]
set_output_delay $clk_io -clock clk [get_ports {mem_ce* mem_we* mem_addr* mem_waddr* mem_wdata* mem_bmask*}]
set_output_delay $clk_io -clock clk [get_ports {own_req* own_intact*}]
set_output_delay $clk_io -clock clk [get_ports {rep_shift rep_update rep_capture rep_sdi*}]
set_output_delay $clk_io -clock clk [get_ports {fuse_addr* fuse_rd fuse_pgm fuse_pgm_bit*}]

# TAP
set_input_delay $tck_io -clock tck [get_ports {trst_n tms tdi}]
set_output_delay $tck_io -clock tck [get_ports {tdo tdo_en}]

# APB
set_input_delay $pclk_io -clock pclk [get_ports {presetn psel penable pwrite}]
set_input_delay $pclk_io -clock pclk [get_ports {paddr* pprot* pstrb* pwdata*}]
set_output_delay $pclk_io -clock pclk [get_ports {prdata* pready pslverr}]
