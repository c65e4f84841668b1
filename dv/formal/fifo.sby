[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang pc_pkg.sv pc_fifo.sv fifo_formal.sv --top fifo_formal -G DEPTH=3
depth4: read_slang pc_pkg.sv pc_fifo.sv fifo_formal.sv --top fifo_formal -G DEPTH=4
prep -top fifo_formal

[files]
../../rtl/pc_pkg.sv
../../rtl/pc_fifo.sv
fifo_formal.sv
