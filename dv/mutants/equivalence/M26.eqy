# The tag loop runs one step past the last entry. That step writes reached_now and unblock at
# index NSAQ, which is out of range and so writes nothing, and its reads feed only those
# writes. Proved at the parameters of both the output and the input queues. No row of this file
# is killed, so the config was shown to refuse M31, whose default does reach these outputs.
[gold]
read_slang --top pc_marker_sizes gold/rtl/pc_pkg.sv gold/rtl/pc_marker.sv gold/dv/mutants/equivalence/pc_marker_sizes.sv
prep -flatten -top pc_marker_sizes
memory_map
opt_clean -purge

[gate]
read_slang --top pc_marker_sizes gold/rtl/pc_pkg.sv gate/rtl/pc_marker.sv gold/dv/mutants/equivalence/pc_marker_sizes.sv
prep -flatten -top pc_marker_sizes
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 1
timeout 20
