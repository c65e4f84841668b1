# The widened cast keeps the cell number zero-extended in the low bits, and the assignment to
# the address drops the bits above it. Those are zero, as is the header space code that they
# replace, so the address is unchanged. The line writes only hdr_err, so every other output is
# taken off both sides before the proof. The two RAMs are left as black boxes. The same config
# refuses M94, whose next cell reaches the address through the fetch.
[gold]
read_slang --blackboxed-module pc_ram_2p --top pc_cbuf_queue gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/pc_sram_2p_model.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_cbuf_link_write.sv gold/rtl/pc_cbuf_scrub.sv gold/rtl/pc_cbuf_queue.sv
prep -flatten -top pc_cbuf_queue
delete -port pc_cbuf_queue/o:* pc_cbuf_queue/w:hdr_err %d
opt_clean -purge

[gate]
read_slang --blackboxed-module pc_ram_2p --top pc_cbuf_queue gold/dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv gold/dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv gold/dv/sram/pc_sram_2p_model.sv gold/rtl/pc_pkg.sv gold/rtl/pc_secded_pkg.sv gold/rtl/pc_ram_2p.sv gold/rtl/pc_secded_enc.sv gold/rtl/pc_secded_dec.sv gold/rtl/pc_rr_arb.sv gold/rtl/pc_cbuf_link_write.sv gold/rtl/pc_cbuf_scrub.sv gate/rtl/pc_cbuf_queue.sv
prep -flatten -top pc_cbuf_queue
delete -port pc_cbuf_queue/o:* pc_cbuf_queue/w:hdr_err %d
opt_clean -purge

[strategy sat]
use sat
depth 1
timeout 60
