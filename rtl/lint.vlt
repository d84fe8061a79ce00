`verilator_config
// The ASAP7 memory macro stub is an empty black box, so its ports are unused
lint_off -rule UNDRIVEN -file "*/fakeram7_64x256.sv"
lint_off -rule UNUSEDSIGNAL -file "*/fakeram7_64x256.sv"
