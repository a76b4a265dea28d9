+incdir+dv/unit
dv/unit/gmd/tb_gmd.vlt
dv/unit/gmd/tb_gmd.sv
