+incdir+dv/gl
dv/gl/bth_gl_sram.sv
dv/gl/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
dv/gl/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/gl/RM_IHPSG13_2P_64x32_c2.sv
