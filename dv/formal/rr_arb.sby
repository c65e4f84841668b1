[tasks]
n8
n12

[options]
mode prove

[engines]
abc pdr

[script]
n8: read_slang pc_rr_arb.sv rr_arb_formal.sv --top rr_arb_formal -G N=8
n12: read_slang pc_rr_arb.sv rr_arb_formal.sv --top rr_arb_formal -G N=12
prep -top rr_arb_formal

[files]
../../rtl/pc_rr_arb.sv
rr_arb_formal.sv
