dv/sram/pc_sram_2p_model.sv
dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
