rtl/gmd/bth_gmd_ctrl.sv
rtl/gmd/bth_gmd_tail.sv
rtl/gmd/bth_gmd_script.sv
rtl/gmd/bth_gmd_body_step.sv
rtl/gmd/bth_gmd_bank.sv
rtl/gmd/bth_gmd_body.sv
rtl/gmd/bth_gmd.sv
