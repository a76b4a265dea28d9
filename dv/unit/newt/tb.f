+incdir+dv/unit
dv/unit/newt/tb_newt.vlt
dv/unit/newt/tb_newt.sv
