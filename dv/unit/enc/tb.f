+incdir+dv/unit
dv/unit/enc/tb_enc.sv
