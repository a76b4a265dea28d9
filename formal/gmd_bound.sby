# Soft pass bound proof, tail row control at d-1 = 4 on 4 lanes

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
read_slang -D SYNTHESIS --top gmd_bound_props bth_gmd_ctrl.sv gmd_bound_props.sv
prep -top gmd_bound_props

[files]
../rtl/gmd/bth_gmd_ctrl.sv
gmd_bound_props.sv
