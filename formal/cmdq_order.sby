[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS bth_pkg.sv bth_cmdq_pkg.sv bth_fifo.sv bth_cmdq_fetch.sv bth_cmdq_hold.sv bth_cmdq_check.sv bth_cmdq_tags.sv bth_cmdq_status.sv bth_cmdq.sv cmdq_order_props.sv cmdq_order_env.sv --top cmdq_order_env
prep -top cmdq_order_env
flatten
opt -full
opt_dff -sat
opt -full

[files]
../rtl/pkg/bth_pkg.sv
../rtl/cmdq/bth_cmdq_pkg.sv
../rtl/common/bth_fifo.sv
../rtl/cmdq/bth_cmdq_fetch.sv
../rtl/cmdq/bth_cmdq_hold.sv
../rtl/cmdq/bth_cmdq_check.sv
../rtl/cmdq/bth_cmdq_tags.sv
../rtl/cmdq/bth_cmdq_status.sv
../rtl/cmdq/bth_cmdq.sv
cmdq_order_props.sv
cmdq_order_env.sv
cmdq_order_dut.svh
