rtl/cmdq/bth_cmdq_pkg.sv
rtl/cmdq/bth_cmdq_fetch.sv
rtl/cmdq/bth_cmdq_hold.sv
rtl/cmdq/bth_cmdq_check.sv
rtl/cmdq/bth_cmdq_tags.sv
rtl/cmdq/bth_cmdq_status.sv
rtl/cmdq/bth_cmdq.sv
