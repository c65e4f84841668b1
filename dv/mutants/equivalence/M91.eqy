# The loop takes one more step, slot 2, which marks a held cell only while held_count is 3.
# held_count never passes 2, because a fetch is started only while the held cells, the landing
# entry and the pop leave room for it, and the cell buffer pops only while a cell is offered.
# The wrapper grants the free list that rule and the push rule of the cell buffer's checker;
# without them held_count wraps on a pop of an empty list. The prover cannot read the
# simulation model of the RAM macro, so the list is proved with its RAM in flops at 16 cells
# (the held-cell logic does not depend on the size; 128 cells did not finish in 10 minutes).
# PDR on the miter, which refuses M90.
[miter]
top pc_cbuf_free_legal
files rtl/pc_pkg.sv rtl/pc_secded_pkg.sv rtl/pc_secded_enc.sv rtl/pc_secded_dec.sv rtl/pc_ram_2p.sv rtl/pc_cbuf_free.sv dv/mutants/equivalence/pc_cbuf_free_legal.sv
parameters CELLS=16
reset !rst_n
engine abc pdr
