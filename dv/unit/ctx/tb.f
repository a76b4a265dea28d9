dv/unit/ctx/tb_ctx.sv
