# sel_q is loaded only from the pick arbiter, whose index names one of the NOQ queues, so with
# deq_valid set one queue always matches. The start slots take deq_hdr only with deq_valid, so
# the header is compared only then. The output queue raises stream_rst with every unit_rst.
# PDR on the miter of the head select, which refuses M123.
[miter]
top pc_outq_pick
files rtl/pc_pkg.sv rtl/pc_rr_arb.sv rtl/pc_outq_hol.sv rtl/pc_outq_pick.sv
reset unit_rst stream_rst
mask deq_hdr deq_valid
engine abc pdr
