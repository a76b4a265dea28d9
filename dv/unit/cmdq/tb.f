+incdir+formal
dv/unit/cmdq/tb_cmdq_ref_pkg.sv
formal/cmdq_order_props.sv
dv/unit/cmdq/tb_cmdq.sv
