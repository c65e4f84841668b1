rtl/pc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_linkctl_if.sv
rtl/pc_fclink_if.sv
rtl/pc_bufstat_if.sv
rtl/pc_fifo.sv
rtl/pc_fc.sv
rtl/sva/pc_fc_chk.sv
dv/tb/fc/fc_tb.sv
