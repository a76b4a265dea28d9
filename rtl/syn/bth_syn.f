rtl/syn/bth_syn.sv
