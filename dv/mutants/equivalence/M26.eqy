# The marker loop runs one step past the last entry. Index NSAQ writes no existing flop and
# its reads feed only those writes, so the mutant is the design.
[gold]
read_slang gold/rtl/pc_pkg.sv gold/rtl/pc_outq_iso.sv --top pc_outq_iso -G NROUTE=6
prep -top pc_outq_iso

[gate]
read_slang gold/rtl/pc_pkg.sv gate/rtl/pc_outq_iso.sv --top pc_outq_iso -G NROUTE=6
prep -top pc_outq_iso

[strategy sat]
use sat
depth 5
