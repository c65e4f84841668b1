# flush_seen differs only in the first cycle after the chip reset. flush_now is the OR of the
# registered port reset and buffer fault, which the same reset clears, so flush_now is 0 in that
# cycle and flush_start is 0 either way. PDR on the miter of the purge unit behind those two
# registers, which refuses M134.
[miter]
top pc_outq_purge_flush
files rtl/pc_pkg.sv rtl/pc_outq_purge.sv dv/mutants/equivalence/pc_outq_purge_flush.sv
reset !rst_n
engine abc pdr
