[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f alloc.f --top alloc_formal
prep -top alloc_formal

[files]
../../rtl/pc_pkg.sv
../../rtl/pc_cfg_if.sv
../../rtl/pc_err_if.sv
../../rtl/pc_req_if.sv
../../rtl/pc_room_if.sv
../../rtl/pc_conn_if.sv
../../rtl/pc_rr_arb.sv
../../rtl/pc_alloc_input.sv
../../rtl/pc_alloc_output.sv
../../rtl/pc_alloc.sv
alloc_formal.sv

[file alloc.f]
pc_pkg.sv
pc_cfg_if.sv
pc_err_if.sv
pc_req_if.sv
pc_room_if.sv
pc_conn_if.sv
pc_rr_arb.sv
pc_alloc_input.sv
pc_alloc_output.sv
pc_alloc.sv
alloc_formal.sv
