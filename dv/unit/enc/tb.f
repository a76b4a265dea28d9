dv/unit/enc/tb_enc.sv
