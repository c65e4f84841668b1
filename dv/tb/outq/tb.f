rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_crc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_stat_if.sv
rtl/pc_linkctl_if.sv
rtl/pc_txpkt_if.sv
rtl/pc_room_if.sv
rtl/pc_beat_if.sv
rtl/pc_notify_if.sv
rtl/pc_obs_if.sv
rtl/pc_fifo.sv
rtl/pc_rr_arb.sv
rtl/pc_secded_enc.sv
rtl/pc_secded_dec.sv
rtl/pc_ram_2p.sv
rtl/pc_cam.sv
rtl/pc_event_pick.sv
rtl/pc_cbuf_free.sv
rtl/pc_cbuf_scrub.sv
rtl/pc_cbuf_link_write.sv
rtl/pc_cbuf_data_scrub.sv
rtl/pc_cbuf_queue.sv
rtl/pc_cbuf_read.sv
rtl/pc_cbuf.sv
rtl/pc_outq_flags.sv
rtl/pc_outq_hol.sv
rtl/pc_outq_err.sv
rtl/pc_outq_free.sv
rtl/pc_outq_purge.sv
rtl/pc_marker.sv
rtl/pc_outq_iso.sv
rtl/pc_outq_notify.sv
rtl/pc_outq_saq.sv
rtl/pc_outq_arrive.sv
rtl/pc_outq_pick.sv
rtl/pc_outq_slots.sv
rtl/pc_outq_dequeue.sv
rtl/pc_outq_stream.sv
rtl/pc_outq_store.sv
rtl/pc_outq.sv
rtl/sva/pc_fifo_chk.sv
rtl/sva/pc_cam_chk.sv
rtl/sva/pc_cbuf_chk.sv
rtl/sva/pc_outq_chk.sv
dv/tb/outq/outq_tb.sv
