rtl/pc_pkg.sv
rtl/pc_secded_pkg.sv
rtl/pc_secded_enc.sv
rtl/pc_secded_dec.sv
rtl/pc_fifo.sv
rtl/pc_rr_arb.sv
rtl/pc_ram_2p.sv
rtl/pc_cbuf_free.sv
rtl/pc_cbuf_scrub.sv
rtl/pc_cbuf_link_write.sv
rtl/pc_cbuf_data_scrub.sv
rtl/pc_cbuf_queue.sv
rtl/pc_cbuf_read.sv
rtl/pc_cbuf.sv
rtl/sva/pc_fifo_chk.sv
rtl/sva/pc_cbuf_chk.sv
-f dv/sim.f
-f dv/fault/fault.f
dv/tb/cbuf/cbuf_tb_pkg.sv
dv/tb/cbuf/cbuf_unit.sv
dv/tb/cbuf/cbuf_tb.sv
