rtl/regs/bth_regs_qch.sv
dv/unit/qch/tb_qch.sv
