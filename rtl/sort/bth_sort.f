rtl/sort/bth_sort.sv
