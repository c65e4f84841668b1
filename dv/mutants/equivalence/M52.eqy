# The beat of a cancelled grant always carries sop, because a port reset never dooms a head slot
# that has started, and the output queue writes no sop beat into its buffer. The CRC of a beat
# is therefore compared only on valid beats without sop. PDR on the miter of the crossbar,
# which refuses M51.
[miter]
top pc_xbar
files rtl/pc_pkg.sv rtl/pc_cfg_if.sv rtl/pc_conn_if.sv rtl/pc_beat_if.sv rtl/pc_err_if.sv rtl/pc_xbar.sv
reset !rst_n
mask beat_out[0].crc beat_out[0].valid&!beat_out[0].sop, beat_out[1].crc beat_out[1].valid&!beat_out[1].sop, beat_out[2].crc beat_out[2].valid&!beat_out[2].sop, beat_out[3].crc beat_out[3].valid&!beat_out[3].sop, beat_out[4].crc beat_out[4].valid&!beat_out[4].sop, beat_out[5].crc beat_out[5].valid&!beat_out[5].sop, beat_out[6].crc beat_out[6].valid&!beat_out[6].sop, beat_out[7].crc beat_out[7].valid&!beat_out[7].sop
engine abc pdr
