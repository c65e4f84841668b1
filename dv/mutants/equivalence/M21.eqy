# out_sop is read only together with out_valid, which resets to 0 and is set again only by a
# load that writes out_sop too. The transmitter takes pkt_sop only with pkt_valid and the start
# slots take out_sop only with out_valid, so each is compared only then. PDR on the miter of the
# word stream, which refuses M42.
[miter]
top pc_outq_stream
files rtl/pc_pkg.sv rtl/pc_crc_pkg.sv rtl/pc_outq_stream.sv
reset unit_rst
mask pkt_sop pkt_valid, out_sop out_valid
engine abc pdr
