dv/unit/gf/tb_gf.sv
