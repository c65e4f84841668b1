# The discard loop starts two steps above the last queue. Those steps read droppable at NIQ + 1
# and NIQ, past its last bit. The simulator reads that as zero in two states, and in four states
# an if on an unknown condition takes no branch, so neither step writes anything and every
# queue below is visited in the same order as before. The front end leaves such a read
# undefined, which the prover would take as either value, so undefined bits are tied to zero on
# both sides. The same config refuses M115.
[gold]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gold/rtl/pc_inq_head.sv
prep -top pc_inq_head
setundef -zero

[gate]
read_slang --top pc_inq_head gold/rtl/pc_pkg.sv gate/rtl/pc_inq_head.sv
prep -top pc_inq_head
setundef -zero

# SAT induction does not finish on the partition of the twelve head timers, so a partition that
# runs into the solver limit goes on to PDR.
[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
