# The prefix OR runs one more doubling when N is a power of two. That step shifts by N, which
# leaves nothing inside the N bits, so the mask is unchanged at every size the switch uses
# (4, 5, 8 and 12 requests).
[gold]
read_slang --top pc_rr_arb_sizes gold/rtl/pc_rr_arb.sv gold/dv/mutants/equivalence/pc_rr_arb_sizes.sv
prep -top pc_rr_arb_sizes

[gate]
read_slang --top pc_rr_arb_sizes gate/rtl/pc_rr_arb.sv gold/dv/mutants/equivalence/pc_rr_arb_sizes.sv
prep -top pc_rr_arb_sizes

[strategy sat]
use sat
depth 5
