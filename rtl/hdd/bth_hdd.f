rtl/hdd/bth_hdd_pkg.sv
rtl/hdd/bth_hdd_resume.sv
rtl/hdd/bth_hdd_bm.sv
rtl/hdd/bth_hdd_chien.sv
rtl/hdd/bth_hdd_out.sv
rtl/hdd/bth_hdd.sv
