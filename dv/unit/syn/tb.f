dv/unit/syn/tb_syn.sv
