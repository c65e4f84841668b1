rtl/sva/pc_fifo_chk.sv
rtl/sva/pc_cam_chk.sv
rtl/sva/pc_cbuf_chk.sv
rtl/sva/pc_lrx_chk.sv
rtl/sva/pc_ltx_chk.sv
rtl/sva/pc_fc_chk.sv
rtl/sva/pc_inq_chk.sv
rtl/sva/pc_outq_chk.sv
rtl/sva/pc_alloc_chk.sv
rtl/sva/pc_xbar_chk.sv
rtl/sva/pc_notify_chk.sv
rtl/sva/pc_ras_chk.sv
rtl/sva/pc_csr_port_chk.sv
rtl/sva/pc_csr_chk.sv
