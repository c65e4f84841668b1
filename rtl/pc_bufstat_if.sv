// Input buffer state and upstream Xoff requests from the input queues to flow control.
interface pc_bufstat_if;
  import pc_pkg::*;

  cell_cnt_t avail_cells;  // neither holding data, committed to an accepted packet, nor reserved
  cell_cnt_t promised_cells;  // credit limit less cells received, promised to the upstream
  logic xoff_req;  // XOFF or XON to send upstream
  logic xoff_xon;  // 1: XON
  prefix_t xoff_prefix;
  logic xoff_ack;  // from flow control, request taken

  modport inq(
      output avail_cells,
      input promised_cells,
      output xoff_req,
      output xoff_xon,
      output xoff_prefix,
      input xoff_ack
  );

  modport fc(
      input avail_cells,
      output promised_cells,
      input xoff_req,
      input xoff_xon,
      input xoff_prefix,
      output xoff_ack
  );
endinterface
