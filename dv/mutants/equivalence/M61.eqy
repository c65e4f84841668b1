# The register block reads cap_port only while cap_valid is 1, and cap_valid is set only by a
# load that writes cap_port too, so cap_port is compared only while cap_valid is 1. PDR on the
# miter of the RAS unit, which refuses M62.
[miter]
top pc_ras
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_err_if.sv rtl/pc_ras_if.sv rtl/pc_ras.sv
reset !rst_n
mask ras.cap_port ras.cap_valid
engine abc pdr
