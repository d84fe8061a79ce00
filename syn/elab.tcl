# Elaboration checks for the synthesized build
if {![info exists ::env(FLOW_HOME)]} {
  puts "ERROR: FLOW_HOME is not set, so the ASAP7 memory macro stub cannot be read"
  exit 1
}
set macro $::env(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv

# Read the design with the macro as a black box
yosys read_slang -DSYNTHESIS -f rtl/mh_d2d.f $macro --top mh_d2d
yosys hierarchy -check -top mh_d2d
yosys proc
yosys flatten
yosys opt_clean

# Fail on undriven, multiply driven and looping nets
yosys check -assert

# Fail on nets left undriven, which the slang front end ties to x
# Drop the don't-care mux inputs that proc makes for reset-plus-enable flops
# first, so that only real x drivers remain.
file mkdir build/elab
yosys opt_expr -mux_undef
yosys write_verilog -noattr build/elab/mh_d2d_elab.v
set handle [open build/elab/mh_d2d_elab.v r]
set undriven 0
foreach line [split [read $handle] "\n"] {
  if {[regexp {'s?[bhd][0-9a-fA-F_zZ]*[xX]} $line]} {
    puts "ERROR: undriven or unknown value: [string trim $line]"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  puts "ERROR: $undriven nets with an x driver"
  exit 1
}

# Fail on any inferred latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
puts "elab: no latch, no combinational loop, no undriven or multiply driven net"
