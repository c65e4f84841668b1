# The withdrawal loop runs one step past the last queue. That step writes doomed, head_eligible,
# granted and candidate at index NIQ, which is out of range and so writes nothing, and its reads
# feed only those writes.
[gold]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gold/rtl/pc_inq_head.sv
prep -top pc_inq_head

[gate]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gate/rtl/pc_inq_head.sv
prep -top pc_inq_head

# SAT induction does not finish on the partition of the twelve head timers, so a partition that
# runs into the solver limit goes on to PDR.
[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
