rtl/enc/bth_enc.sv
