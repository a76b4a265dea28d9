rtl/regs/bth_regs_pkg.sv
rtl/regs/bth_regs_qch.sv
rtl/regs/bth_regs.sv
