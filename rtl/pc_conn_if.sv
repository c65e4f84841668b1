// Grants from the allocator to the crossbar, one per output per cycle.
interface pc_conn_if;
  import pc_pkg::*;

  logic [NPORT-1:0] grant_valid;  // per output
  port_t [NPORT-1:0] grant_src;
  oq_t [NPORT-1:0] grant_oq;
  logic [NPORT-1:0] done;  // per output, the last beat of a packet passed

  modport alloc(output grant_valid, output grant_src, output grant_oq, input done);

  modport xbar(input grant_valid, input grant_src, input grant_oq, output done);
endinterface
