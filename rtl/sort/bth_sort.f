rtl/sort/bth_sort.sv
rtl/sort/bth_sort_queue.sv
