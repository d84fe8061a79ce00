[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mh_pkg.sv mh_pack_arb.sv mh_pack_arb_m16.sv miter_m16.sv --top miter_m16
prep -top miter_m16

[files]
mh_pkg.sv
mh_pack_arb.sv
mh_pack_arb_m16.sv
miter_m16.sv
