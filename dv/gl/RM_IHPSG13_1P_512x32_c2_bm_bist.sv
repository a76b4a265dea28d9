// RM_IHPSG13_1P_512x32_c2_bm_bist model

`timescale 1ns / 1ps
`include "bth_gl_sram_1p.svh"

`BTH_GL_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist, 9, 32)
