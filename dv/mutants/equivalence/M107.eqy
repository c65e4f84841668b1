# hit_index keeps its default only without a hit. enq_q then takes the output port, and the
# isolation logic reads bound_index only with bound_refused, which needs a hit, so bound_index
# is compared only then. PDR on the miter of the lookup, which refuses M104.
[miter]
top pc_inq_lookup
files rtl/pc_pkg.sv rtl/pc_inq_lookup.sv
reset !rst_n
mask bound_index bound_refused
engine abc pdr
