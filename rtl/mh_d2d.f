rtl/mh_pkg.sv
rtl/mh_regs_pkg.sv
rtl/mh_crc32_pkg.sv
rtl/mh_sync.sv
rtl/mh_ram_sp.sv
rtl/mh_rf.sv
rtl/mh_xing.sv
rtl/mh_rseq.sv
rtl/mh_rstc.sv
rtl/mh_chan.sv
rtl/mh_pack_txq.sv
rtl/mh_pack_arb.sv
rtl/mh_pack.sv
rtl/mh_unpack_rxbuf.sv
rtl/mh_unpack.sv
rtl/mh_crc32.sv
rtl/mh_retry.sv
rtl/mh_lctl.sv
rtl/mh_regs_reset.sv
rtl/mh_regs_apb.sv
rtl/mh_regs_file.sv
rtl/mh_regs.sv
rtl/mh_probe.sv
rtl/mh_d2d.sv
