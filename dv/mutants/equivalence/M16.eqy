# The loop over the SAQ grant counts runs one step past the last SAQ. That step writes
# granted_cells[NSAQ], which is out of range and so writes nothing, and its reads feed only that
# write. The submodules hold no mutated line and are the same black boxes on both sides.
[gold]
read_slang --allow-toplevel-iface-ports --blackboxed-module pc_cbuf --blackboxed-module pc_inq_iso --blackboxed-module pc_cam --blackboxed-module pc_inq_lookup --blackboxed-module pc_inq_rx --blackboxed-module pc_inq_bad --blackboxed-module pc_inq_head --blackboxed-module pc_inq_xfer --blackboxed-module pc_inq_events --top pc_inq gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/pc_sram_2p_model.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_rxpkt_if.sv gold/rtl/pc_bufstat_if.sv gold/rtl/pc_req_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_obs_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_scrub.sv gold/rtl/pc_cbuf_link_write.sv gold/rtl/pc_cbuf_data_scrub.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_event_pick.sv gold/rtl/pc_marker.sv gold/rtl/pc_inq_lookup.sv gold/rtl/pc_inq_rx.sv gold/rtl/pc_inq_head.sv gold/rtl/pc_inq_bad.sv gold/rtl/pc_inq_events.sv gold/rtl/pc_inq_xfer.sv gold/rtl/pc_inq_iso.sv gold/rtl/pc_inq.sv
prep -flatten -top pc_inq
memory_map
opt_clean -purge

[gate]
read_slang --allow-toplevel-iface-ports --blackboxed-module pc_cbuf --blackboxed-module pc_inq_iso --blackboxed-module pc_cam --blackboxed-module pc_inq_lookup --blackboxed-module pc_inq_rx --blackboxed-module pc_inq_bad --blackboxed-module pc_inq_head --blackboxed-module pc_inq_xfer --blackboxed-module pc_inq_events --top pc_inq gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/pc_sram_2p_model.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_rxpkt_if.sv gold/rtl/pc_bufstat_if.sv gold/rtl/pc_req_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_obs_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_scrub.sv gold/rtl/pc_cbuf_link_write.sv gold/rtl/pc_cbuf_data_scrub.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_event_pick.sv gold/rtl/pc_marker.sv gold/rtl/pc_inq_lookup.sv gold/rtl/pc_inq_rx.sv gold/rtl/pc_inq_head.sv gold/rtl/pc_inq_bad.sv gold/rtl/pc_inq_events.sv gold/rtl/pc_inq_xfer.sv gold/rtl/pc_inq_iso.sv gate/rtl/pc_inq.sv
prep -flatten -top pc_inq
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 1
timeout 20
