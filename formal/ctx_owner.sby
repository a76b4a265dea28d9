[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ctx_owner_props bth_pkg.sv bth_ctx_table.sv bth_cmdq_hold.sv ctx_owner_props.sv
prep -top ctx_owner_props

[files]
../rtl/pkg/bth_pkg.sv
../rtl/ctx/bth_ctx_table.sv
../rtl/cmdq/bth_cmdq_hold.sv
ctx_owner_props.sv
