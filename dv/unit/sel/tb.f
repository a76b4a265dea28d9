+incdir+dv/unit
dv/unit/sel/tb_sel.vlt
dv/unit/sel/tb_sel.sv
