+incdir+dv/unit
-f rtl/syn/bth_syn.f
dv/unit/hdd/tb_hdd.vlt
dv/unit/hdd/tb_hdd.sv
