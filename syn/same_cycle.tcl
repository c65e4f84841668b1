# SAME-CYCLE PORTS
# Unit, port pattern and the share of the period, in percent, that the unit's own side of the
# signal may use. The two sides of one signal add up to 100. Every other port of a unit is a
# registered boundary or a top-level port. A pattern that matches no port stops the constraints.
# The cell buffer pc_cbuf has no row: its read outputs come from the head of its output FIFO.
set same_cycle_ports {
  pc_alloc  room*.grant_valid       25
  pc_alloc  room*.grant_q           25
  pc_alloc  room*.grant_src         25
  pc_alloc  room*.grant_cells       25
  pc_outq   room.grant_valid        75
  pc_outq   room.grant_q            75
  pc_outq   room.grant_src          75
  pc_outq   room.grant_cells        75

  pc_inq    req.head_valid          35
  pc_inq    req.head_eligible       35
  pc_inq    req.head_out            35
  pc_inq    req.head_route          35
  pc_inq    req.head_len            35
  pc_alloc  req*.head_valid         65
  pc_alloc  req*.head_eligible      65
  pc_alloc  req*.head_out           65
  pc_alloc  req*.head_route         65
  pc_alloc  req*.head_len           65

  pc_alloc  req*.head_busy          25
  pc_alloc  req*.grant_valid        25
  pc_alloc  req*.grant_q            25
  pc_alloc  req*.grant_discard      25
  pc_inq    req.head_busy           75
  pc_inq    req.grant_valid         75
  pc_inq    req.grant_q             75
  pc_inq    req.grant_discard       75

  pc_outq   pkt.valid               30
  pc_outq   pkt.sop                 30
  pc_outq   pkt.cells               30
  pc_ltx    pkt.valid               70
  pc_ltx    pkt.sop                 70
  pc_ltx    pkt.cells               70
  pc_ltx    pkt.ready               30
  pc_outq   pkt.ready               70

  pc_inq    bufstat.avail_cells     25
  pc_fc     bufstat.avail_cells     75
  pc_fc     bufstat.promised_cells  30
  pc_inq    bufstat.promised_cells  70
}
