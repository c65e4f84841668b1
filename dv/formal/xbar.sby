[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -f xbar.f --top xbar_formal
prep -top xbar_formal

[files]
../../rtl/pc_pkg.sv
../../rtl/pc_cfg_if.sv
../../rtl/pc_err_if.sv
../../rtl/pc_conn_if.sv
../../rtl/pc_beat_if.sv
../../rtl/pc_xbar.sv
xbar_formal.sv

[file xbar.f]
pc_pkg.sv
pc_cfg_if.sv
pc_err_if.sv
pc_conn_if.sv
pc_beat_if.sv
pc_xbar.sv
xbar_formal.sv
