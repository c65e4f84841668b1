rtl/pc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_notify_if.sv
rtl/pc_rr_arb.sv
rtl/pc_notify.sv
dv/tb/notify/notify_tb.sv
