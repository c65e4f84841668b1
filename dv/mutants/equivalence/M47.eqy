# init_timer is read only in LINK_INIT, and both ways into LINK_INIT, a bring-up from LINK_DOWN
# and an INIT request while up, load it with 0 on the same edge. PDR on the miter of the flow
# control unit.
[miter]
top pc_fc
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_err_if.sv rtl/pc_linkctl_if.sv rtl/pc_fclink_if.sv rtl/pc_bufstat_if.sv rtl/pc_fifo.sv rtl/pc_fc.sv
reset !rst_n
engine abc pdr
