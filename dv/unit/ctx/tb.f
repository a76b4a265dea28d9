+incdir+dv/unit
dv/unit/ctx/tb_ctx.sv
