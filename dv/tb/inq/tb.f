rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_stat_if.sv
rtl/pc_rxpkt_if.sv
rtl/pc_bufstat_if.sv
rtl/pc_req_if.sv
rtl/pc_beat_if.sv
rtl/pc_notify_if.sv
rtl/pc_fifo.sv
rtl/pc_rr_arb.sv
rtl/pc_secded_enc.sv
rtl/pc_secded_dec.sv
rtl/pc_ram_2p.sv
rtl/pc_cbuf_free.sv
rtl/pc_cbuf_queue.sv
rtl/pc_cbuf_read.sv
rtl/pc_cbuf.sv
rtl/pc_cam.sv
rtl/pc_inq_rx.sv
rtl/pc_inq_xfer.sv
rtl/pc_inq_iso.sv
rtl/pc_inq.sv
rtl/sva/pc_fifo_chk.sv
rtl/sva/pc_cam_chk.sv
rtl/sva/pc_cbuf_chk.sv
rtl/sva/pc_inq_chk.sv
dv/tb/inq/inq_tb.sv
