# Sign-off checks of one routed run

source $::env(SCRIPTS_DIR)/load.tcl

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set summary_file $reports/pnr_check.txt
set failures {}

proc fail { text } {
  lappend ::failures $text
  puts "pnr_check: FAIL: $text"
}

proc note { channel text } {
  puts $channel $text
  puts "pnr_check: $text"
}

# Require the flow's final outputs
foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef \
    $reports/5_route_drc.rpt] {
  if { ![file exists $file] } {
    puts "pnr_check: FAIL: [file tail $file] is missing"
    exit 1
  }
}

# Load the routed design with its extracted parasitics
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef
set summary [open $summary_file w]
puts $summary "design $::env(DESIGN_NAME)"

# Count the standard cells, without fill, tap and decap
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] eq "CORE" && ![string match -nocase "*DECAP*" [$master getName]] } {
    incr cells
  }
}
note $summary "cells $cells"
note $summary "macros $macros"

# Count the router's DRC violations, and fail on a line that is not understood
set handle [open $reports/5_route_drc.rpt r]
set violations 0
set unparsed 0
while { [gets $handle line] >= 0 } {
  if { [regexp {^\s*violation type:} $line] } {
    incr violations
  } elseif { ![regexp {^\s*(srcs:|bbox|layer|\s*$)} $line] } {
    incr unparsed
  }
}
close $handle
note $summary "drc_violations $violations"
if { $violations > 0 } {
  fail "$violations router DRC violations"
}
if { $unparsed > 0 } {
  fail "$unparsed lines of 5_route_drc.rpt not understood"
}

# Count the signal nets left without a complete route
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
note $summary "unrouted_nets $unrouted"
if { $unrouted > 0 } {
  fail "$unrouted signal nets unrouted"
}
if { ![design_is_routed] } {
  fail "the router reports unrouted nets"
}

# Fail on a clock, port delay or loop missing from the constraints
if { ![check_setup -verbose -no_clock -unconstrained_endpoints -loops \
  -no_input_delay -no_output_delay -multiple_clock] } {
  fail "check_setup found unclocked, unconstrained or looping logic"
}

# Require the stated clock periods
foreach {name period} {lnk_clk 3125 fab_clk 3125 apb_clk 5000} {
  set clock [get_clocks -quiet $name]
  if { [llength $clock] > 0 && abs([get_property $clock period] - $period) > 0.01 } {
    fail "$name has a period of [get_property $clock period] ps, not $period ps"
  }
}

# Read the constraints that the flow wrote, one command per entry
set handle [open $results/6_final.sdc r]
set commands {}
set pending ""
while { [gets $handle line] >= 0 } {
  if { [string index $line end] eq "\\" } {
    append pending [string range $line 0 end-1] " "
    continue
  }
  set pending [string trim [regsub -all {\s+} "$pending$line" " "]]
  if { $pending ne "" && [string index $pending 0] ne "#" } {
    lappend commands $pending
  }
  set pending ""
}
close $handle

# Stated clocks, uncertainties and port budgets. A constraint that eases one
# of them fails the run, as does a timing exception other than the APB ones.
set periods {lnk_clk 3125 fab_clk 3125 apb_clk 5000}
set port_clocks {i_lnk_clk lnk_clk i_clk lnk_clk i_rd_clk lnk_clk i_fab_clk fab_clk
  i_wr_clk fab_clk i_apb_clk apb_clk}
set jitter 15
set offset_setup 55
set offset_hold 40
set apb_bound 3125
if { $::env(DESIGN_NAME) in {mh_d2d mh_lane_repair} } {
  set io_max 0.40
  set io_min 0.05
} else {
  set io_max 0.30
  set io_min 0.0
}

# Check each command against them
set clocks {}
set clock_ports {}
array set delays {}
array set uncertainty {}
set unknown 0
foreach command $commands {
  switch -regexp -matchvar match -- $command {
    {^(current_design|set_propagated_clock) } {
    }
    {^create_clock -name (\S+) -period (\S+)(?: \[get_ports \{([^\}]+)\}\])?$} {
      lassign $match -> name period port
      if { ![dict exists $periods $name] || abs($period - [dict get $periods $name]) > 0.01 } {
        fail "clock $name with a period of $period ps is not a stated clock"
      } elseif { $port ne "" && (![dict exists $port_clocks $port] ||
          [dict get $port_clocks $port] ne $name) } {
        fail "clock $name is on port $port, which does not carry it"
      }
      lappend clocks $name
      if { $port ne "" } {
        lappend clock_ports $port
      }
    }
    {^set_clock_uncertainty -(setup|hold) (\S+) (\w+)$} {
      lassign $match -> kind value name
      set least [expr { $kind eq "setup" && $name in {lnk_clk fab_clk} ? $jitter : 0 }]
      if { $value < $least - 0.01 } {
        fail "$kind uncertainty of $name is $value ps, less than $least ps"
      }
      set uncertainty($name,$kind) 1
    }
    {^set_clock_uncertainty -(?:rise|fall)_from \[get_clocks \{(\w+)\}\] -(?:rise|fall)_to \[get_clocks \{(\w+)\}\]\s+-(setup|hold) (\S+)$} {
      lassign $match -> from to kind value
      set least [expr { $kind eq "setup" ? $offset_setup : $offset_hold }]
      if { $value < $least - 0.01 } {
        fail "$kind uncertainty from $from to $to is $value ps, less than $least ps"
      }
      set uncertainty($from,$to,$kind) 1
    }
    {^set_(?:input|output)_delay (\S+) -clock \[get_clocks \{(\w+)\}\] (.*)\[get_ports \{([^\}]+)\}\]$} {
      lassign $match -> value name options port
      set period [expr { [dict exists $periods $name] ? [dict get $periods $name] : 0 }]
      if { [regexp -- {-max } $options] } {
        set delays($port,max) 1
        if { $value < $period * $io_max - 0.01 } {
          fail "port $port has a maximum delay of $value ps, less than $io_max of the period"
        }
      }
      if { [regexp -- {-min } $options] } {
        set delays($port,min) 1
        if { $value > $period * $io_min + 0.01 } {
          fail "port $port has a minimum delay of $value ps, more than $io_min of the period"
        }
      }
    }
    {^set_max_delay -ignore_clock_latency -from (.*) -to (.*) (\S+)$} {
      lassign $match -> from to value
      if { [string match *apb_clk* $from] == [string match *apb_clk* $to] || $value > $apb_bound + 0.01 } {
        fail "maximum delay $value ps is not an APB crossing bound"
      }
    }
    {^set_false_path -hold -from (.*) -to (.*)$} {
      lassign $match -> from to
      if { [string match *apb_clk* $from] == [string match *apb_clk* $to] } {
        fail "a hold false path is not an APB crossing"
      }
    }
    default {
      incr unknown
      puts "pnr_check: not understood in 6_final.sdc: $command"
    }
  }
}
if { $unknown > 0 } {
  fail "$unknown commands of 6_final.sdc not understood"
}

# Require a clock on every clock port, one of the PLL clocks, and every uncertainty
foreach bterm [[ord::get_db_block] getBTerms] {
  set port [$bterm getName]
  if { [dict exists $port_clocks $port] && $port ni $clock_ports } {
    fail "clock port $port carries no clock"
  }
}
if { "lnk_clk" ni $clocks && "fab_clk" ni $clocks } {
  fail "neither PLL clock is defined"
}
foreach name {lnk_clk fab_clk} {
  if { $name in $clocks && ![info exists uncertainty($name,setup)] } {
    fail "$name has no setup uncertainty"
  }
}
if { "lnk_clk" in $clocks && "fab_clk" in $clocks } {
  foreach {from to} {lnk_clk fab_clk fab_clk lnk_clk} {
    foreach kind {setup hold} {
      if { ![info exists uncertainty($from,$to,$kind)] } {
        fail "no $kind uncertainty from $from to $to"
      }
    }
  }
}

# Require separate minimum and maximum delays on every port but the clocks
set missing 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set port [$bterm getName]
  if { [lsearch -exact {POWER GROUND} [$bterm getSigType]] >= 0 || $port in $clock_ports } {
    continue
  }
  foreach limit {min max} {
    if { ![info exists delays($port,$limit)] } {
      incr missing
      if { $missing <= 10 } {
        puts "pnr_check: port $port has no -$limit delay"
      }
    }
  }
}
note $summary "ports_without_min_or_max_delay $missing"
if { $missing > 0 } {
  fail "$missing port delays missing from 6_final.sdc"
}

# Require both corners, then report worst setup and hold slack per corner
foreach required {WC BC} {
  if { [lsearch -exact $::env(CORNERS) $required] < 0 } {
    fail "corner $required is not among the corners '$::env(CORNERS)'"
  }
}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $min_max]
    if { $worst > 1e29 } {
      note $summary "${check}_$corner none"
      fail "no $check paths at $corner"
      continue
    }
    note $summary [format "%s_%s %.1f" $check $corner $worst]
    if { $worst < 0 } {
      fail [format "%s slack %.1f ps at %s" $check $worst $corner]
      report_checks -path_delay [string range $min_max 1 end] -scenes $corner \
        -fields {fanout capacitance slew} -digits 1 >> $reports/pnr_check_paths.txt
    }
  }
}

# Require every shape and instance pin of each supply net to be connected
foreach net {VDD VSS} {
  if { [catch { check_power_grid -net $net -error_file $reports/pnr_check_$net.rpt } ok] || $ok != 1 } {
    fail "supply net $net is not fully connected, see pnr_check_$net.rpt"
  }
}

# Measure the spread between the earliest and the latest arrival at each output
# of the aligner. Its timing model in mh_lane_rx has one clock-to-output arc,
# taken from the latest arrival, so hold from an aligner output there must have
# that much slack to spare. The arrival is read from the endpoint report,
# because the arrival property of a path point crashed this OpenSTA.
proc port_arrival { port min_max corner } {
  sta::redirect_string_begin
  report_checks -to $port -path_delay $min_max -scenes $corner -format end -digits 2
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if { [regexp {^\s*\S+ \(output\)\s+-?[0-9.]+\s+(-?[0-9.]+)\s+-?[0-9.]+} $line -> arrival] } {
      return $arrival
    }
  }
  return ""
}

if { $::env(DESIGN_NAME) eq "mh_lane_align" } {
  foreach corner $::env(CORNERS) {
    set spread 0
    foreach port [all_outputs] {
      set late [port_arrival $port max $corner]
      set early [port_arrival $port min $corner]
      if { $late eq "" || $early eq "" } {
        fail "no arrival at [get_name $port] at $corner"
        continue
      }
      set spread [expr { max($spread, $late - $early) }]
    }
    note $summary [format "output_spread_%s %.1f" $corner $spread]
  }
}

# Hold the paths from the aligner macros to that spread
if { $::env(DESIGN_NAME) eq "mh_lane_rx" } {
  set lef [lsearch -inline -glob $::env(ADDITIONAL_LEFS) */mh_lane_align.lef]
  set spread_file [file rootname $lef]_spread.txt
  array set spread {}
  if { $lef ne "" && [file exists $spread_file] } {
    set handle [open $spread_file r]
    while { [gets $handle line] >= 0 } {
      if { [regexp {^output_spread_(\S+) (-?[0-9.]+)$} $line -> corner value] } {
        set spread($corner) $value
      }
    }
    close $handle
  }
  set macros [get_cells -filter "ref_name == mh_lane_align" *]
  set outputs [get_pins -of_objects $macros -filter "direction == output"]
  if { [llength $macros] == 0 || [llength $outputs] == 0 } {
    fail "no aligner macro outputs in mh_lane_rx"
  }
  foreach corner $::env(CORNERS) {
    if { ![info exists spread($corner)] } {
      fail "no aligner output spread at $corner in $spread_file"
      continue
    }
    set paths [find_timing_paths -through $outputs -path_delay min -scenes $corner \
      -sort_by_slack -group_path_count 1]
    if { [llength $paths] == 0 } {
      fail "no hold paths from the aligner macros at $corner"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    note $summary [format "macro_output_hold_%s %.1f spread %.1f" $corner $worst $spread($corner)]
    if { $worst < $spread($corner) } {
      fail [format "hold slack %.1f ps from an aligner output at %s, below its spread of %.1f ps" \
        $worst $corner $spread($corner)]
    }
  }
}

if { [llength $failures] > 0 } {
  note $summary "result FAIL"
  close $summary
  exit 1
}
note $summary "result PASS"
close $summary
