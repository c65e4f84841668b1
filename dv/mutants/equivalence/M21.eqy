# The reset value of out_sop is overwritten by every header load before out_valid rises, and
# out_sop is used only together with out_valid. The flat wrapper compares pkt.sop only while
# pkt.valid is high. Both flops start from their reset values, are left out of the name match
# and are proved by induction, with the two outputs that read them in one partition.
# The cell buffer holds no mutated line and is kept as the same black box on both sides.
[gold]
read_slang --top pc_outq_flat --blackboxed-module pc_cbuf gold/dv/sram/pc_sram_2p_model.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_linkctl_if.sv gold/rtl/pc_txpkt_if.sv gold/rtl/pc_room_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_outq_flags.sv gold/rtl/pc_outq_iso.sv gold/rtl/pc_outq_notify.sv gold/rtl/pc_outq.sv gold/dv/mutants/equivalence/pc_outq_flat.sv
prep -top pc_outq_flat
setattr -set init 1'0 w:out_valid
setattr -set init 1'0 w:out_sop

[gate]
read_slang --top pc_outq_flat --blackboxed-module pc_cbuf gold/dv/sram/pc_sram_2p_model.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_crc_pkg.sv gold/rtl/pc_cfg_if.sv gold/rtl/pc_err_if.sv gold/rtl/pc_stat_if.sv gold/rtl/pc_linkctl_if.sv gold/rtl/pc_txpkt_if.sv gold/rtl/pc_room_if.sv gold/rtl/pc_beat_if.sv gold/rtl/pc_notify_if.sv gold/rtl/pc_fifo.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_cam.sv gold/rtl/pc_cbuf_free.sv gold/rtl/pc_cbuf_queue.sv gold/rtl/pc_cbuf_read.sv gold/rtl/pc_cbuf.sv gold/rtl/pc_outq_flags.sv gold/rtl/pc_outq_iso.sv gold/rtl/pc_outq_notify.sv gate/rtl/pc_outq.sv gold/dv/mutants/equivalence/pc_outq_flat.sv
prep -top pc_outq_flat
setattr -set init 1'0 w:out_valid
setattr -set init 1'1 w:out_sop

[match pc_outq_flat]
gold-nomatch u_outq.out_sop
gold-nomatch pkt.sop
gold-nomatch pkt.valid
gold-nomatch u_outq.out_valid

[collect pc_outq_flat]
group pkt_sop,pkt_valid,u_outq.word_taken,u_outq.sop_taken

[strategy sat]
use sat
depth 5
