rtl/sel/bth_sel_pkg.sv
rtl/sel/bth_sel_score.sv
rtl/sel/bth_sel_summary.sv
rtl/sel/bth_sel_choose.sv
rtl/sel/bth_sel_fix.sv
rtl/sel/bth_sel.sv
