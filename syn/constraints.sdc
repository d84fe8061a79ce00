# Moosehead-D2D timing constraints (ASAP7 units: ps)

current_design mh_d2d

# The flow takes the period for abc from the first clk_period line
set clk_period 3125
set apb_period 10000
set io_max 0.40
set io_min 0.05

# Clocks
create_clock -name lnk_clk -period $clk_period [get_ports i_lnk_clk]
create_clock -name apb_clk -period $apb_period [get_ports i_apb_clk]

# The fabric clock runs at p/q of the link clock from the same PLL. It is timed
# at the link period as a synchronous partner, which is its worst case at 1/1.
create_clock -name fab_clk -period $clk_period [get_ports i_fab_clk]

# The APB clock is unrelated to the PLL; its paths cross on synchronizers only
set_clock_groups -asynchronous -group {lnk_clk fab_clk} -group {apb_clk}

# Port groups by domain
set link_inputs [get_ports {i_lnk_rst_n i_lnk_sync i_ratio_p* i_ratio_q* i_phy_rx_* i_phy_link_up}]
set link_outputs [get_ports {o_ratio_* o_phy_* o_irq}]
set fab_inputs [get_ports {i_fab_rst_n i_msg_* i_axis_*}]
set fab_outputs [get_ports {o_msg_* o_axis_*}]
set apb_inputs [get_ports {i_apb_rst_n i_apb_psel i_apb_penable i_apb_pwrite i_apb_paddr* i_apb_pwdata* i_apb_pstrb* i_apb_pprot*}]
set apb_outputs [get_ports {o_apb_*}]

# Separate minimum and maximum delays on every port
foreach {clock period inputs outputs} [list \
    lnk_clk $clk_period $link_inputs $link_outputs \
    fab_clk $clk_period $fab_inputs $fab_outputs \
    apb_clk $apb_period $apb_inputs $apb_outputs] {
  set_input_delay -max [expr {$period * $io_max}] -clock $clock $inputs
  set_input_delay -min [expr {$period * $io_min}] -clock $clock $inputs
  set_output_delay -max [expr {$period * $io_max}] -clock $clock $outputs
  set_output_delay -min [expr {$period * $io_min}] -clock $clock $outputs
}
