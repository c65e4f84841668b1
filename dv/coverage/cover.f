dv/coverage/pc_inq_cover.sv
dv/coverage/pc_outq_cover.sv
dv/coverage/pc_link_cover.sv
dv/coverage/pc_buffer_cover.sv
