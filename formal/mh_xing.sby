[tasks]
r1_1_fault bmc
r1_2_fault bmc
r2_3_fault bmc
r3_4_fault bmc
r1_4_fault bmc
r3_5_fault bmc
r7_8_fault bmc
s2_3_3_4_fault bmc
s1_2_1_1_fault bmc
r1_1_steady bmc
r1_2_steady bmc
r2_3_steady bmc
r3_4_steady bmc
r1_4_steady bmc
r3_5_steady bmc
r7_8_steady bmc
s2_3_3_4_steady bmc
s1_2_1_1_steady bmc
r3_4_race bmc
s1_2_1_1_race bmc
r1_1_cover cover
r3_4_cover cover
r1_4_cover cover
r7_8_cover cover
s2_3_3_4_cover cover
s1_2_1_1_cover cover

[options]
bmc: mode bmc
cover: mode cover
r1_1_fault: depth 40
r1_2_fault: depth 64
r2_3_fault: depth 80
r3_4_fault: depth 80
r1_4_fault: depth 100
r3_5_fault: depth 75
r7_8_fault: depth 74
s2_3_3_4_fault: depth 52
s1_2_1_1_fault: depth 40
r1_1_steady: depth 48
r1_2_steady: depth 80
r2_3_steady: depth 80
r3_4_steady: depth 80
r1_4_steady: depth 100
r3_5_steady: depth 75
r7_8_steady: depth 74
s2_3_3_4_steady: depth 52
s1_2_1_1_steady: depth 40
r3_4_race: depth 80
s1_2_1_1_race: depth 40
r1_1_cover: depth 40
r3_4_cover: depth 60
r1_4_cover: depth 60
r7_8_cover: depth 60
s2_3_3_4_cover: depth 48
s1_2_1_1_cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
r1_1_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=0
r1_2_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G STEADY=0
r2_3_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G STEADY=0
r3_4_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=0
r1_4_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=0
r3_5_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=5 -G STEADY=0
r7_8_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=7 -G Q=8 -G STEADY=0
s2_3_3_4_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G P2=3 -G Q2=4 -G STEADY=0
s1_2_1_1_fault: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G P2=1 -G Q2=1 -G STEADY=0
r1_1_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=1
r1_2_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G STEADY=1
r2_3_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G STEADY=1
r3_4_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=1
r1_4_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=1
r3_5_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=5 -G STEADY=1
r7_8_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=7 -G Q=8 -G STEADY=1
s2_3_3_4_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G P2=3 -G Q2=4 -G STEADY=1
s1_2_1_1_steady: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G P2=1 -G Q2=1 -G STEADY=1
r3_4_race: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=0 -G RACES=1
s1_2_1_1_race: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G P2=1 -G Q2=1 -G STEADY=0 -G RACES=1
r1_1_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=1 -G STEADY=0
r3_4_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=3 -G Q=4 -G STEADY=0
r1_4_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=4 -G STEADY=0
r7_8_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=7 -G Q=8 -G STEADY=0
s2_3_3_4_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=2 -G Q=3 -G P2=3 -G Q2=4 -G STEADY=1
s1_2_1_1_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_xing.sv mh_rseq.sv mh_rstc.sv mh_xing_prop.sv --top mh_xing_prop -G P=1 -G Q=2 -G P2=1 -G Q2=1 -G STEADY=1
prep -top mh_xing_prop
formalff -declockgate

[files]
../rtl/mh_pkg.sv
../rtl/mh_sync.sv
../rtl/mh_xing.sv
../rtl/mh_rseq.sv
../rtl/mh_rstc.sv
mh_xing_prop.sv
