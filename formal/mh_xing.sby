[tasks]
r1_1_fault fault
r1_2_fault fault
r2_3_fault fault
r3_4_fault fault
r1_4_fault fault
r3_5_fault fault
r1_1_steady steady
r1_2_steady steady
r2_3_steady steady
r3_4_steady steady
r1_4_steady steady
r3_5_steady steady
r3_4_cover cover
r1_4_cover cover
r1_1_cover cover

[options]
fault: mode bmc
steady: mode bmc
cover: mode cover
depth 160
r1_1_fault: depth 40
r1_1_steady: depth 48
r1_2_fault: depth 64
r1_2_steady: depth 80
r2_3_fault: depth 120
r2_3_steady: depth 120
r1_4_fault: depth 100
r1_4_steady: depth 100

[engines]
smtbmc yices

[script]
r1_1_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=0
r1_2_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G STEADY=0
r2_3_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G STEADY=0
r3_4_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=0
r1_4_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=0
r3_5_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=5 -G STEADY=0
r1_1_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=1
r1_2_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G STEADY=1
r2_3_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G STEADY=1
r3_4_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=1
r1_4_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=1
r3_5_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=5 -G STEADY=1
r3_4_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=0
r1_4_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=0
r1_1_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=0
prep -top mh_xing_prop
formalff -declockgate

[files]
../rtl/mh_pkg.sv
../rtl/mh_sync.sv
../rtl/mh_xing.sv
../rtl/mh_rseq.sv
../rtl/mh_rstc.sv
mh_xing_prop.sv
