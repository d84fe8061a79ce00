rtl/mh_pkg.sv
rtl/mh_sync.sv
rtl/mh_xing.sv
rtl/mh_rseq.sv
rtl/mh_rstc.sv
dv/unit/rseq_xing/tb_xing_check.sv
dv/unit/rseq_xing/tb_rseq_xing.sv
