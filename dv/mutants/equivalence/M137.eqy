# The loop runs one step past the last slot. That step writes lost_slot[NSLOT], which is out of
# range and so writes nothing, and its read of slot_lost feeds only that write. The output queue
# instantiates the purge with the default of two slots.
[gold]
read_slang --top pc_outq_purge gold/rtl/pc_pkg.sv gold/rtl/pc_outq_purge.sv
prep -top pc_outq_purge

[gate]
read_slang --top pc_outq_purge gold/rtl/pc_pkg.sv gate/rtl/pc_outq_purge.sv
prep -top pc_outq_purge

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
