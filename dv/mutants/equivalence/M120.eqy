# dropping is read only with in_packet, and in_packet leaves its reset only through a header
# beat, which writes dropping too. PDR on the miter of the arrival unit, which refuses M33.
[miter]
top pc_outq_arrive
files rtl/pc_pkg.sv rtl/pc_fifo.sv rtl/pc_outq_arrive.sv
reset !rst_n
engine abc pdr
