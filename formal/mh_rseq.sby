[tasks]
r1_1 bmc
r1_2 bmc
r2_3 bmc
r3_4 bmc
r5_7 bmc
r7_8 bmc
r1_4 bmc
r3_5 bmc
r8_31 bmc
r31_32 bmc
r1_1_cover cover
r7_8_cover cover
r31_32_cover cover

[options]
bmc: mode bmc
cover: mode cover
depth 80
r8_31: depth 200
r31_32: depth 200
r31_32_cover: depth 200

[engines]
smtbmc yices

[script]
r1_1: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=1 -G Q=1
r1_1_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=1 -G Q=1
r1_2: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=1 -G Q=2
r2_3: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=2 -G Q=3
r3_4: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=3 -G Q=4
r5_7: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=5 -G Q=7
r7_8: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=7 -G Q=8
r7_8_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=7 -G Q=8
r1_4: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=1 -G Q=4
r8_31: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=8 -G Q=31
r31_32: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=31 -G Q=32
r31_32_cover: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=31 -G Q=32
r3_5: read_slang -DSYNTHESIS mh_pkg.sv mh_sync.sv mh_rseq.sv mh_rstc.sv mh_rseq_prop.sv --top mh_rseq_prop -G P=3 -G Q=5
prep -top mh_rseq_prop

[files]
../rtl/mh_pkg.sv
../rtl/mh_sync.sv
../rtl/mh_rseq.sv
../rtl/mh_rstc.sv
mh_rseq_prop.sv
