rtl/newt/bth_newt.sv
