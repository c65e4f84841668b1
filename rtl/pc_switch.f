rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_crc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_stat_if.sv
rtl/pc_ras_if.sv
rtl/pc_rxpkt_if.sv
rtl/pc_linkctl_if.sv
rtl/pc_fclink_if.sv
rtl/pc_bufstat_if.sv
rtl/pc_txpkt_if.sv
rtl/pc_req_if.sv
rtl/pc_room_if.sv
rtl/pc_beat_if.sv
rtl/pc_conn_if.sv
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
rtl/pc_lrx.sv
rtl/pc_ltx_skid.sv
rtl/pc_ltx_ack.sv
rtl/pc_ltx_rbuf.sv
rtl/pc_ltx_replay.sv
rtl/pc_ltx_out.sv
rtl/pc_ltx_room.sv
rtl/pc_ltx.sv
rtl/pc_fc.sv
rtl/pc_marker.sv
rtl/pc_inq_lookup.sv
rtl/pc_inq_rx.sv
rtl/pc_inq_head.sv
rtl/pc_inq_bad.sv
rtl/pc_inq_events.sv
rtl/pc_inq_xfer.sv
rtl/pc_inq_iso.sv
rtl/pc_inq_room.sv
rtl/pc_inq_dequeue.sv
rtl/pc_inq.sv
rtl/pc_outq_flags.sv
rtl/pc_outq_hol.sv
rtl/pc_outq_err.sv
rtl/pc_outq_free.sv
rtl/pc_outq_purge.sv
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
rtl/pc_alloc_input.sv
rtl/pc_alloc_output.sv
rtl/pc_alloc.sv
rtl/pc_xbar.sv
rtl/pc_notify.sv
rtl/pc_ras.sv
rtl/pc_csr_port.sv
rtl/pc_csr.sv
rtl/pc_switch.sv
