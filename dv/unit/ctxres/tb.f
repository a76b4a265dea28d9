+incdir+dv/unit
-f rtl/ctx/bth_ctx.f
dv/unit/ctxres/tb_ctxres.sv
