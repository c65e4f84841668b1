# The free index is used by the CAM only together with its free valid, which the release loop
# sets along with a new index, so the default reaches no flop. The index and valid nets are
# left out of the name match, so the release loop and the CAM are proved in one partition.
[gold]
read_slang --top pc_outq_flat --blackboxed-module pc_cbuf gold/dv/sram/pc_sram_2p_model.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_linkctl_if.sv gold/rtl/pc_txpkt_if.sv gold/rtl/pc_room_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_outq_flags.sv gold/rtl/pc_outq_iso.sv gold/rtl/pc_outq_notify.sv gold/rtl/pc_outq.sv gold/dv/mutants/equivalence/pc_outq_flat.sv
prep -top pc_outq_flat

[gate]
read_slang --top pc_outq_flat --blackboxed-module pc_cbuf gold/dv/sram/pc_sram_2p_model.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_linkctl_if.sv gold/rtl/pc_txpkt_if.sv gold/rtl/pc_room_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_outq_flags.sv gate/rtl/pc_outq_iso.sv gold/rtl/pc_outq_notify.sv gold/rtl/pc_outq.sv gold/dv/mutants/equivalence/pc_outq_flat.sv
prep -top pc_outq_flat

[match pc_outq_flat]
gold-nomatch u_outq.cam_free_index
gold-nomatch u_outq.u_iso.cam_free_index
gold-nomatch u_outq.u_cam.free_index
gold-nomatch u_outq.cam_free_valid
gold-nomatch u_outq.u_iso.cam_free_valid
gold-nomatch u_outq.u_cam.free_valid

[strategy sat]
use sat
depth 5
