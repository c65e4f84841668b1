# The loop takes one more step, slot 2, which marks a held cell only while held_count is 3.
# held_count never passes 2, because a fetch is started only while the held cells, the landing
# entry and the pop leave room for it. The prover cannot read the simulation model of the RAM
# macro, so the free list is proved with its RAM in flops at the output buffer's 128 cells. The
# RAM data never reaches held_count. PDR on the miter of the free list, which refuses M90.
[miter]
top pc_cbuf_free
files rtl/pc_pkg.sv rtl/pc_secded_pkg.sv rtl/pc_secded_enc.sv rtl/pc_secded_dec.sv rtl/pc_ram_2p.sv rtl/pc_cbuf_free.sv
parameters CELLS=128 MACRO=0
reset !rst_n
engine abc pdr
