# Static timing of the synthesized block or unit

source $::env(SCRIPTS_DIR)/util.tcl

set summary_file $::env(REPORTS_DIR)/sta_summary.txt
set paths_file $::env(REPORTS_DIR)/sta_paths.txt
set corners $::env(CORNERS)
set slow WC
set path_count 20

# Load both corners and the netlist
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
puts "sta: netlist linked, constraints read, corners $corners"
report_clock_properties

# Fail on constraint gaps, which check_setup lists as it finds them
if { ![check_setup -verbose -no_clock -unconstrained_endpoints -loops \
  -no_input_delay -no_output_delay -multiple_clock] } {
  puts "sta: ERROR: check_setup found unclocked, unconstrained or looping logic"
  exit 1
}
puts "sta: check_setup clean"

set summary [open $summary_file w]

proc summary_line { channel line } {
  puts $channel $line
  puts "sta: $line"
}

proc slack_text { value } {
  if { $value > 1e29 } {
    return "unconstrained"
  }
  return [format "%.1f" $value]
}

# Report worst slack and total negative slack per corner
puts $summary "Worst slack per corner (ps)"
puts $summary [format "%-8s %-6s %14s %14s" corner check "worst slack" "total negative"]
foreach corner $corners {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $min_max]
    set total [sta::total_negative_slack -scene $corner $min_max]
    summary_line $summary [format "%-8s %-6s %14s %14.1f" $corner $check [slack_text $worst] $total]
  }
}
puts $summary ""

# Report the worst slack between two sets of pins or clocks at one corner
proc pair_slack { from to corner delay } {
  if { [llength $from] == 0 || [llength $to] == 0 } {
    return "no paths"
  }
  set ends [find_timing_paths -from $from -to $to -path_delay $delay -scenes $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    return "no paths"
  }
  return [slack_text [get_property [lindex $ends 0] slack]]
}

# Collect the clock pairs that the design has
set pairs {}
foreach {launch capture} {
  lnk_clk lnk_clk
  lnk_clk fab_clk
  fab_clk lnk_clk
  fab_clk fab_clk
  apb_clk apb_clk
  apb_clk lnk_clk
  lnk_clk apb_clk
  apb_clk fab_clk
  fab_clk apb_clk
} {
  # A unit alone may lack a clock, but the adapter has all three and the lane
  # repair block has no fabric clock
  if { [llength [get_clocks -quiet $launch]] == 0 || [llength [get_clocks -quiet $capture]] == 0 } {
    if { $::env(DESIGN_NAME) eq "mh_d2d" || ($::env(DESIGN_NAME) eq "mh_lane_repair" &&
        "fab_clk" ni [list $launch $capture]) } {
      puts "sta: ERROR: clock $launch or $capture is not defined"
      exit 1
    }
    continue
  }
  lappend pairs $launch $capture
}

# Find the register pins of each clock once
foreach clock [all_clocks] {
  set name [get_name $clock]
  set clock_pins($name) [all_registers -clock_pins -clock $name]
  set data_pins($name) [all_registers -data_pins -clock $name]
}

# Report worst slack for each clock pair at both corners, with and without ports
puts "sta: slack per clock pair"
foreach {check delay} {setup max hold min} {
  puts $summary "Worst $check slack per clock pair (ps)"
  puts $summary [format "%-10s %-10s %12s %12s %12s %12s" launch capture \
    "WC all" "WC reg-reg" "BC all" "BC reg-reg"]
  foreach {launch capture} $pairs {
    set row [list $launch $capture]
    foreach corner {WC BC} {
      lappend row [pair_slack [get_clocks $launch] [get_clocks $capture] $corner $delay]
      lappend row [pair_slack $clock_pins($launch) $data_pins($capture) $corner $delay]
    }
    summary_line $summary [format "%-10s %-10s %12s %12s %12s %12s" {*}$row]
  }
  puts $summary ""
}

# Capture the full report of the worst path of a clock pair
proc worst_path_text { launch capture corner delay } {
  sta::redirect_string_begin
  set failed [catch {
    report_checks -from [get_clocks $launch] -to [get_clocks $capture] -path_delay $delay \
      -scenes $corner -group_path_count 1 -endpoint_path_count 1 -sort_by_slack
  } message]
  set text [sta::redirect_string_end]
  if { $failed } {
    puts "sta: ERROR: report_checks from $launch to $capture failed: $message"
    exit 1
  }
  # Keep the first path only
  set second [string first "Startpoint:" $text 1]
  if { $second > 0 } {
    set text [string range $text 0 [expr { $second - 1 }]]
  }
  return $text
}

# Pick one term of a path report
# The last line of a clock edge is the capture edge, so take the Delay column of
# the last matching line.
proc path_term { text pattern } {
  set matches [regexp -all -inline -line \
    "^\\s*(-?\[0-9.\]+)\\s+-?\[0-9.\]+\\s+$pattern\\s*\$" $text]
  if { [llength $matches] == 0 } {
    return none
  }
  return [format "%.1f" [expr { abs([lindex $matches end]) }]]
}

# Check the uncertainty, capture edge and crossing bound that the worst path of
# each pair is charged with against the values set in the constraints. Setup
# is read at the slow corner and hold at the fast one.
puts "sta: checking uncertainty and bounds against the constraints"
set uncertainty_file $::env(REPORTS_DIR)/sta_uncertainty.txt
set uncertainty_paths [open $uncertainty_file w]
set mismatches 0
array set checked {pll 0 apb 0}
set pll_clocks {lnk_clk fab_clk}
puts $summary "Clock uncertainty and crossing bound on the worst path of each pair (ps)"
puts $summary [format "%-10s %-10s %-6s %-26s %10s %10s" launch capture check term set reported]
foreach {launch capture} $pairs {
  set within [expr { $launch eq $capture }]
  set pll [expr { $launch in $pll_clocks && $capture in $pll_clocks }]
  set apb_crossing [expr { !$within && "apb_clk" in [list $launch $capture] }]
  foreach {check delay corner} {setup max WC hold min BC} {
    set text [worst_path_text $launch $capture $corner $delay]
    puts $uncertainty_paths "$launch to $capture, $check at $corner"
    puts $uncertainty_paths $text

    # Skip a pair without paths, except a cut APB crossing, whose hold check must find none
    set found [expr { [string first "Startpoint:" $text] >= 0 }]
    if { !$found && !($apb_crossing && $check eq "hold") } {
      summary_line $summary [format "%-10s %-10s %-6s %-26s %10s %10s" $launch $capture $check \
        path - "no paths"]
      continue
    }
    if { $pll && !$within } {
      incr checked(pll)
    } elseif { $apb_crossing && $check eq "setup" } {
      incr checked(apb)
    }
    # Compare the terms that the constraints set for this kind of pair
    if { $apb_crossing && $check eq "hold" } {
      set terms [list "hold check" "no paths" [expr { $found ? "path" : "no paths" }]]
    } elseif { $apb_crossing } {
      set terms [list max_delay [format "%.1f" $::apb_xing_bound] [path_term $text max_delay] \
        "clock uncertainty" none [path_term $text "(?:inter-)?clock uncertainty"]]
    } else {
      if { $pll && !$within } {
        set label "inter-clock uncertainty"
        set value [expr { $check eq "setup" ? $::xing_offset + $::pll_jitter : $::xing_offset }]
      } else {
        set label "clock uncertainty"
        set value [expr { $pll && $check eq "setup" ? $::pll_jitter : 0 }]
      }
      set reported [path_term $text "(?:inter-)?clock uncertainty"]
      if { $reported ne "none" && [path_term $text $label] eq "none" } {
        set reported "wrong kind"
      }
      set terms [list $label [expr { $value == 0 ? "none" : [format "%.1f" $value] }] $reported]
      if { $check eq "setup" } {
        set period [expr { $capture eq "apb_clk" ? $::apb_period : $::clk_period }]
        lappend terms "capture edge" [format "%.1f" $period] \
          [path_term $text "clock $capture \\(rise edge\\)"]
      }
    }

    # Report every term and count those that differ from the constraints
    foreach {term expected reported} $terms {
      if { $expected eq "none" && $reported eq "0.0" } {
        set reported none
      }
      set line [format "%-10s %-10s %-6s %-26s %10s %10s" $launch $capture $check $term \
        $expected $reported]
      if { $reported ne $expected } {
        append line "  MISMATCH"
        incr mismatches
      }
      summary_line $summary $line
    }
  }
}
close $uncertainty_paths
puts $summary ""
puts "sta: worst path of each clock pair written to $uncertainty_file"
if { $mismatches > 0 } {
  puts "sta: ERROR: $mismatches uncertainty or bound terms differ from the constraints"
  exit 1
}

# Require one crossing path of each kind to have shown its terms
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
if { "lnk_clk" in $clocks && "fab_clk" in $clocks && $checked(pll) == 0 } {
  puts "sta: ERROR: no link-fabric crossing path to check the uncertainty on"
  exit 1
}
if { "apb_clk" in $clocks && [llength [lsearch -all -inline $clocks *_clk]] > 1 &&
    $checked(apb) == 0 } {
  puts "sta: ERROR: no APB crossing path to check the bound on"
  exit 1
}

# Name the unit that holds a pin, from the hierarchy in its flattened name
proc pin_unit { pin } {
  set name [get_full_name $pin]
  set slash [string last "/" $name]
  if { $slash < 0 } {
    return port
  }
  set instance [string range $name 0 [expr { $slash - 1 }]]
  set dot [string last "." $instance]
  if { $dot < 0 } {
    return top
  }
  return [string range $instance 0 [expr { $dot - 1 }]]
}

# Count the link-fabric crossing endpoints with negative hold slack
# Each is listed with the units at both ends, and the summary gives the setup
# slack left at them, which hold buffers can use.
puts "sta: counting crossing endpoints with negative hold slack"
set hold_file $::env(REPORTS_DIR)/sta_hold_xing.txt
set hold_list [open $hold_file w]
set register_data_pins {}
foreach clock {lnk_clk fab_clk} {
  if { [info exists data_pins($clock)] } {
    foreach pin $data_pins($clock) {
      dict set register_data_pins [get_full_name $pin] 1
    }
  }
}
puts $summary "Link-fabric crossing endpoints with negative hold slack"
puts $summary [format "%-10s %-10s %-6s %9s %9s %10s %12s" launch capture corner endpoints \
  registers "worst (ps)" "WC setup (ps)"]
foreach {launch capture} {lnk_clk fab_clk fab_clk lnk_clk} {
  if { [llength [get_clocks -quiet $launch]] == 0 || [llength [get_clocks -quiet $capture]] == 0 } {
    summary_line $summary [format "%-10s %-10s %s" $launch $capture "clock not defined"]
    continue
  }
  foreach corner $corners {
    set ends [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
      -path_delay min -scenes $corner -slack_max 0 -group_path_count 1000000 \
      -endpoint_path_count 1 -sort_by_slack]
    set seen {}
    set pins {}
    set registers 0
    set units {}
    set worst {}
    foreach end $ends {
      set slack [get_property $end slack]
      set endpoint [get_property $end endpoint]
      set finish [get_full_name $endpoint]
      if { $slack >= 0 || [dict exists $seen $finish] } {
        continue
      }
      dict set seen $finish 1
      lappend pins $endpoint
      if { [dict exists $register_data_pins $finish] } {
        incr registers
      }
      set startpoint [get_property $end startpoint]
      set start [get_full_name $startpoint]
      if { $worst eq "" } {
        set worst [list $slack $start $finish]
      }
      set key "[pin_unit $startpoint] -> [pin_unit $endpoint]"
      dict incr units $key
      puts $hold_list [format "%-10s %-10s %-6s %8.1f  %s -> %s" $launch $capture $corner $slack \
        $start $finish]
    }
    if { [llength $pins] == 0 } {
      summary_line $summary [format "%-10s %-10s %-6s %9d %9d %10s %12s" $launch $capture \
        $corner 0 0 - -]
      continue
    }
    set setup_ends [find_timing_paths -to $pins -path_delay max -scenes WC \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    set setup [expr { [llength $setup_ends] > 0 ?
      [slack_text [get_property [lindex $setup_ends 0] slack]] : "no paths" }]
    summary_line $summary [format "%-10s %-10s %-6s %9d %9d %10.1f %12s" $launch $capture \
      $corner [llength $pins] $registers [lindex $worst 0] $setup]
    summary_line $summary "  worst: [lindex $worst 1] -> [lindex $worst 2]"
    foreach key [lsort [dict keys $units]] {
      summary_line $summary [format "  %6d  %s" [dict get $units $key] $key]
    }
  }
}
close $hold_list
puts $summary ""
puts "sta: crossing endpoints with negative hold slack written to $hold_file"

# List the worst setup paths at the slow corner, one per endpoint
puts $summary "Worst setup paths at $slow (ps)"
puts $summary [format "%10s  %-10s %-10s %s" slack launch capture "startpoint -> endpoint"]
set ends [find_timing_paths -path_delay max -scenes $slow -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
set listed 0
foreach end [lrange $ends 0 [expr { $path_count - 1 }]] {
  set start [get_full_name [get_property $end startpoint]]
  set finish [get_full_name [get_property $end endpoint]]
  set launch [get_name [get_property $end startpoint_clock]]
  set capture [get_name [get_property $end endpoint_clock]]
  puts $summary [format "%10s  %-10s %-10s %s -> %s" [slack_text [get_property $end slack]] \
    $launch $capture $start $finish]
  incr listed
}
if { $listed == 0 } {
  puts "sta: ERROR: no setup paths found"
  exit 1
}
puts $summary ""

# Write the full worst paths for analysis
report_checks -path_delay max -scenes $slow -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout capacitance slew} -digits 1 \
  > $paths_file
puts "sta: full paths written to $paths_file"

puts $summary "end of report"
close $summary
