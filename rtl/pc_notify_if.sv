// Internal Xoff and Xon notification, an output's request or the broadcast to every input.
interface pc_notify_if;
  import pc_pkg::*;

  logic valid;
  logic ready;  // request side only
  logic xon;  // 0: XOFF
  prefix_t prefix;  // input key space, extended by the output's own turn
  port_t sender;  // input that last sent into the queue

  modport src(output valid, input ready, output xon, output prefix, output sender);

  modport arb(input valid, output ready, input xon, input prefix, input sender);

  modport bcast(output valid, output xon, output prefix, output sender);

  modport sink(input valid, input xon, input prefix, input sender);
endinterface
