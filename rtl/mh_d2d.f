rtl/mh_pkg.sv
rtl/mh_sync.sv
rtl/mh_ram_sp.sv
rtl/mh_xing.sv
rtl/mh_rseq.sv
rtl/mh_chan.sv
rtl/mh_pack.sv
rtl/mh_unpack.sv
rtl/mh_retry.sv
rtl/mh_lctl.sv
rtl/mh_regs.sv
rtl/mh_d2d.sv
