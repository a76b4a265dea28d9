rtl/pkg/bth_pkg.sv
rtl/pkg/bth_gf_tables_pkg.sv
rtl/pkg/bth_gf_pkg.sv
rtl/pkg/bth_gmd_pkg.sv
-f rtl/common/common.f
-f rtl/regs/bth_regs.f
-f rtl/cmdq/bth_cmdq.f
-f rtl/dma/bth_dma.f
-f rtl/enc/bth_enc.f
-f rtl/ctx/bth_ctx.f
-f rtl/syn/bth_syn.f
-f rtl/hdd/bth_hdd.f
-f rtl/sort/bth_sort.f
-f rtl/newt/bth_newt.f
-f rtl/gmd/bth_gmd.f
-f rtl/sel/bth_sel.f
rtl/top/bth_soft_pass.sv
rtl/top/bth_soft.sv
rtl/top/bth_soft_out.sv
rtl/top/bth_top.sv
