// Error events from one unit instance to the RAS block.
interface pc_err_if;
  import pc_pkg::*;

  err_event_t ev;  // at most one event per cycle

  modport src(output ev);

  modport ras(input ev);
endinterface
