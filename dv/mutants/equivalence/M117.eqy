# The withdrawal loop runs one step past the last queue. That step writes doomed, head_eligible,
# granted and candidate at index NIQ, which is out of range and so writes nothing, and its reads
# feed only those writes.
[gold]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gold/rtl/pc_inq_head.sv
prep -top pc_inq_head

[gate]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gate/rtl/pc_inq_head.sv
prep -top pc_inq_head

[strategy sat]
use sat
depth 5
