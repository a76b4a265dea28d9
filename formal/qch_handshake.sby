# Q-Channel handshake proof

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top qch_handshake_props bth_sync.sv bth_regs_qch.sv qch_handshake_props.sv
prep -top qch_handshake_props

[files]
../rtl/common/bth_sync.sv
../rtl/regs/bth_regs_qch.sv
qch_handshake_props.sv
