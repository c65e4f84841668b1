# The loop runs one step past the last output queue. That step writes headroom_next[NOQ], which
# is out of range and so writes nothing, and its reads feed only that write.
[gold]
read_slang --top pc_alloc_output gold/rtl/pc_pkg.sv gold/rtl/pc_alloc_output.sv
prep -top pc_alloc_output

[gate]
read_slang --top pc_alloc_output gold/rtl/pc_pkg.sv gate/rtl/pc_alloc_output.sv
prep -top pc_alloc_output

[strategy sat]
use sat
depth 5
