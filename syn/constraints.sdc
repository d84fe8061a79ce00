# Moosehead-D2D timing constraints (ASAP7 units: ps)

set design $::env(DESIGN_NAME)
current_design $design

# The flow takes the period for abc from the first clk_period line
set clk_period 3125

# The APB clock is timed at its highest frequency, 200 MHz
set apb_period 5000

# Edge offset allowed between the link and fabric clock pins, 25 ps of skew
# and 15 ps of jitter, and the period jitter of each PLL clock
set xing_offset 40
set pll_jitter 15

# Clocks of the block and of each unit, by port name
proc clock_on { name period port } {
  if { [llength [get_ports -quiet $port]] > 0 } {
    create_clock -name $name -period $period [get_ports $port]
  }
}

clock_on lnk_clk $clk_period i_lnk_clk
clock_on lnk_clk $clk_period i_clk
clock_on apb_clk $apb_period i_apb_clk

# The fabric clock runs at p/q of the link clock from the same PLL. It is timed
# at the link period as a synchronous partner, which is its worst case at 1/1.
clock_on fab_clk $clk_period i_fab_clk

# A crossing alone is timed in its transmit direction, written by the fabric
# and read by the link. The receive direction is its mirror at the same period.
clock_on fab_clk $clk_period i_wr_clk
clock_on lnk_clk $clk_period i_rd_clk

# Time a unit without a clock port, the CRC network, against a virtual link clock
if { [llength [all_clocks]] == 0 } {
  create_clock -name lnk_clk -period $clk_period
}

# Charge the edge offset to every path between the PLL clocks in both
# directions. Setup between them also takes one period of jitter, because the
# capture edge meets a link edge one period after the launch. Within one clock,
# hold compares launch and capture on the same edge, where jitter cancels, so
# only setup takes the jitter there.
set pll_clocks [get_clocks -quiet {lnk_clk fab_clk}]
if { [llength $pll_clocks] > 0 } {
  set_clock_uncertainty -setup $pll_jitter $pll_clocks
  set_clock_uncertainty -hold 0 $pll_clocks
}
if { [llength $pll_clocks] == 2 } {
  foreach {from to} {lnk_clk fab_clk fab_clk lnk_clk} {
    set_clock_uncertainty -setup -from [get_clocks $from] -to [get_clocks $to] \
      [expr {$xing_offset + $pll_jitter}]
    set_clock_uncertainty -hold -from [get_clocks $from] -to [get_clocks $to] $xing_offset
  }
}

# Bound the APB crossings
# The APB clock is unrelated to the PLL, so paths between it and the PLL clocks
# have no hold relation and are cut for hold. Setup is held to the shorter of
# one link period and two APB periods. Each side samples the request or
# response fields three of its own edges after the toggle reaches its
# synchronizer, so two periods of the sampling clock always pass first.
set apb_xing_bound [expr {min($clk_period, 2 * $apb_period)}]
if { [llength [get_clocks -quiet apb_clk]] > 0 } {
  set_max_delay -ignore_clock_latency -from [get_clocks apb_clk] -to $pll_clocks $apb_xing_bound
  set_max_delay -ignore_clock_latency -from $pll_clocks -to [get_clocks apb_clk] $apb_xing_bound
  set_false_path -hold -from [get_clocks apb_clk] -to $pll_clocks
  set_false_path -hold -from $pll_clocks -to [get_clocks apb_clk]
}

# Domain of each data port, for the block and for each unit laid out alone
proc port_domain { design port } {
  set rules {
    mh_d2d {fab {i_fab_rst_n i_msg_* o_msg_* i_axis_* o_axis_*} apb {i_apb_* o_apb_*}}
    mh_lane_repair {apb {i_apb_* o_apb_*}}
    mh_lane_regs {apb {i_apb_* o_apb_*}}
    mh_chan {fab {*}}
    mh_rseq {fab {i_fab_rst_n o_fab_*}}
    mh_xing {fab {i_wr_*}}
    mh_regs {apb {i_apb_rst_n i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* o_prdata*
      o_pready o_pslverr}}
  }
  if { [dict exists $rules $design] } {
    dict for {domain patterns} [dict get $rules $design] {
      foreach pattern $patterns {
        if { [string match $pattern $port] } {
          return $domain
        }
      }
    }
  }
  return lnk
}

set clock_ports {i_lnk_clk i_clk i_fab_clk i_apb_clk i_wr_clk i_rd_clk}
foreach domain {lnk fab apb} {
  set inputs($domain) {}
  set outputs($domain) {}
}
foreach port [all_inputs] {
  set name [get_name $port]
  if { [lsearch -exact $clock_ports $name] < 0 } {
    lappend inputs([port_domain $design $name]) $port
  }
}
foreach port [all_outputs] {
  lappend outputs([port_domain $design [get_name $port]]) $port
}

# Ports of a block, the adapter or the lane repair controller, get 40% of the
# period outside it. A unit laid out alone gives 30% to the unit on the far
# side of each port, which leaves 70% for a path between a port and a register
# and 40% for a path through the unit.
set blocks {mh_d2d mh_lane_repair}
if { $design in $blocks } {
  set io_max 0.40
  set in_min 0.05
  set out_min 0.05
} else {
  set io_max 0.30
  set in_min 0.0
  set out_min 0.0
}

# Unit port delays count from the clock at one of the unit's own registers,
# because in the block the unit on the far side sits on the same clock tree.
# Without it, hold at an input is checked against the whole insertion delay
# and the repair buffers every input of the replay RAM. A unit input may change
# as soon as that clock arrives, and a unit output must hold until then, so
# hold is covered from one unit into the next.
proc reference { design clock } {
  if { $design in $::blocks } {
    return {}
  }
  set pins [all_registers -edge_triggered -clock_pins -clock $clock]
  if { [llength $pins] == 0 } {
    return {}
  }
  return [list -reference_pin [lindex $pins 0]]
}

# Separate minimum and maximum delays on every port
foreach {domain clock period} [list lnk lnk_clk $clk_period fab fab_clk $clk_period \
    apb apb_clk $apb_period] {
  if { [llength $inputs($domain)] > 0 } {
    set ref [reference $design $clock]
    set_input_delay -max [expr {$period * $io_max}] -clock $clock {*}$ref $inputs($domain)
    set_input_delay -min [expr {$period * $in_min}] -clock $clock {*}$ref $inputs($domain)
  }
  if { [llength $outputs($domain)] > 0 } {
    set ref [reference $design $clock]
    set_output_delay -max [expr {$period * $io_max}] -clock $clock {*}$ref $outputs($domain)
    set_output_delay -min [expr {$period * $out_min}] -clock $clock {*}$ref $outputs($domain)
  }
}
