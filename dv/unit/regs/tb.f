+incdir+dv/tb
dv/unit/regs/tb_regs.vlt
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_dpi.c
