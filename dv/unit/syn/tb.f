+incdir+dv/unit
dv/unit/syn/tb_syn.vlt
dv/unit/syn/tb_syn.sv
