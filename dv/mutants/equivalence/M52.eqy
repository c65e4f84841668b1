# The beat of a cancelled grant always carries bad, and a packet whose trailer is bad leaves
# the switch with END_NULL, which carries no CRC-32, so the CRC of a beat is compared only on
# valid beats without bad. The beat need not carry sop: the miter found a cancel in the cycle
# after the first beat of the packet moved. PDR on the miter of the crossbar, which refuses M51.
[miter]
top pc_xbar
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_conn_if.sv rtl/pc_beat_if.sv rtl/pc_err_if.sv rtl/pc_xbar.sv
reset !rst_n
mask beat_out[0].crc beat_out[0].valid&!beat_out[0].bad, beat_out[1].crc beat_out[1].valid&!beat_out[1].bad, beat_out[2].crc beat_out[2].valid&!beat_out[2].bad, beat_out[3].crc beat_out[3].valid&!beat_out[3].bad, beat_out[4].crc beat_out[4].valid&!beat_out[4].bad, beat_out[5].crc beat_out[5].valid&!beat_out[5].bad, beat_out[6].crc beat_out[6].valid&!beat_out[6].bad, beat_out[7].crc beat_out[7].valid&!beat_out[7].bad
engine abc pdr
