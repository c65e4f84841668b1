# ready differs only during the chip reset and in the first cycle after it. The request
# register of every output queue is cleared by the same reset and set by a pick no earlier than
# that cycle, so no request meets the changed ready. PDR on the miter of the merge with those
# registers in front of it, which refuses M140.
[miter]
top pc_notify_sources
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_notify_if.sv rtl/pc_rr_arb.sv rtl/pc_notify.sv dv/mutants/equivalence/pc_notify_sources.sv
reset !rst_n
engine abc pdr
