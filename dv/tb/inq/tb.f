-f rtl/pc_switch.f
-f rtl/pc_sva.f
dv/tb/inq/inq_tb.sv
