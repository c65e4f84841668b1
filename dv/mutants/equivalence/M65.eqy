# The loop runs one step past the last nibble. That step writes ones_q[NNIBBLE], which is out of
# range and so writes nothing, and every nibble below it is written as before.
[gold]
read_slang --top pc_csr_port gold/rtl/pc_pkg.sv gold/rtl/pc_csr_port.sv
prep -top pc_csr_port

[gate]
read_slang --top pc_csr_port gold/rtl/pc_pkg.sv gate/rtl/pc_csr_port.sv
prep -top pc_csr_port

[strategy sat]
use sat
depth 5
