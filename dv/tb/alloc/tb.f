rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_crc_pkg.sv
rtl/pc_cfg_if.sv
rtl/pc_err_if.sv
rtl/pc_req_if.sv
rtl/pc_room_if.sv
rtl/pc_conn_if.sv
rtl/pc_rr_arb.sv
rtl/pc_alloc_input.sv
rtl/pc_alloc_output.sv
rtl/pc_alloc.sv
rtl/sva/pc_alloc_chk.sv
dv/tb/alloc/alloc_tb.sv
