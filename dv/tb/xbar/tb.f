rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_crc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_beat_if.sv
rtl/pc_conn_if.sv
rtl/pc_xbar.sv
rtl/sva/pc_xbar_chk.sv
dv/tb/xbar/xbar_tb.sv
