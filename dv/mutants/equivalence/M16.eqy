# The loop over the SAQ grant counts runs one step past the last SAQ. That step writes
# granted_cells[NSAQ], which is out of range and so writes nothing, and its reads feed only that
# write. Refuses M22 (the flush value of the same counts).
[gold]
read_slang --top pc_inq_room gold/rtl/pc_pkg.sv gold/rtl/pc_inq_room.sv
prep -top pc_inq_room

[gate]
read_slang --top pc_inq_room gold/rtl/pc_pkg.sv gate/rtl/pc_inq_room.sv
prep -top pc_inq_room

[strategy sat]
use sat
depth 5
