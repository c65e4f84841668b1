# init_timer is read only in LINK_INIT, and both ways into LINK_INIT, a bring-up from LINK_DOWN
# and an INIT request while up, load it with 0 on the same edge. The invariant lets the timers
# of the two copies differ outside LINK_INIT (state 1), and every other flop must agree, which
# makes the miter inductive. k-induction on the miter of the flow control unit, which refuses
# M45.
[miter]
top pc_fc
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_err_if.sv rtl/pc_linkctl_if.sv rtl/pc_fclink_if.sv rtl/pc_bufstat_if.sv rtl/pc_fifo.sv rtl/pc_fc.sv
reset !rst_n
invariant init_timer when state=1
engine smtbmc
depth 2
