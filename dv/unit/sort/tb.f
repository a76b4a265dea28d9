+incdir+dv/unit
dv/unit/sort/tb_sort.vlt
dv/unit/sort/tb_sort_queue.sv
dv/unit/sort/tb_sort.sv
