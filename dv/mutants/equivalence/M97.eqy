# link_landing is set in every cycle after a reset cycle, so link_code shows the link read port
# and link_held takes it with no read behind it. Only data that its reader takes with a valid
# follows link_code there: the read addresses, which the RAMs take only with their read enables,
# free_cell, taken only with free_valid, and the chain and link error events, whose sources are
# picked only by their valid bit (bit 34). Each is compared only then. link_code is used for the
# second and later cells of a read, and the first cell of every read is released before them,
# which loads link_held again. PDR on the miter of the reader, which refuses M143.
[miter]
top pc_cbuf_read
files rtl/pc_pkg.sv rtl/pc_secded_pkg.sv rtl/pc_secded_dec.sv rtl/pc_cbuf_read.sv
reset !rst_n
mask data_rd_addr data_rd_en, link_rd_addr link_rd_en, tag_rd_addr tag_rd_en, free_cell free_valid, link_err link_err[34], chain_err chain_err[34]
engine abc pdr
