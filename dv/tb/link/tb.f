rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_crc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_stat_if.sv
rtl/pc_rxpkt_if.sv
rtl/pc_linkctl_if.sv
rtl/pc_fclink_if.sv
rtl/pc_bufstat_if.sv
rtl/pc_txpkt_if.sv
rtl/pc_fifo.sv
rtl/pc_secded_enc.sv
rtl/pc_secded_dec.sv
rtl/pc_ram_2p.sv
rtl/pc_ltx_skid.sv
rtl/pc_ltx_ack.sv
rtl/pc_ltx_rbuf.sv
rtl/pc_ltx_replay.sv
rtl/pc_ltx_out.sv
rtl/pc_ltx_room.sv
rtl/pc_lrx.sv
rtl/pc_ltx.sv
rtl/pc_fc.sv
-f dv/fault/fault.f
dv/tb/link/link_tb_pkg.sv
dv/tb/link/link_tb.sv
rtl/sva/pc_fifo_chk.sv
rtl/sva/pc_lrx_chk.sv
rtl/sva/pc_ltx_chk.sv
rtl/sva/pc_fc_chk.sv
