rtl/pc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_stat_if.sv
rtl/pc_ras_if.sv
rtl/pc_ras.sv
rtl/pc_csr_port.sv
rtl/pc_csr.sv
rtl/sva/pc_ras_chk.sv
rtl/sva/pc_csr_port_chk.sv
rtl/sva/pc_csr_chk.sv
dv/tb/csr/csr_tb.sv
