rtl/ctx/bth_ctx_pkg.sv
rtl/ctx/bth_ctx_store.sv
rtl/ctx/bth_ctx_table.sv
rtl/ctx/bth_ctx_resume_build.sv
rtl/ctx/bth_ctx_resume.sv
rtl/ctx/bth_ctx.sv
