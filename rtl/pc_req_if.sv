// Queue heads of one input and the grants for them.
interface pc_req_if;
  import pc_pkg::*;

  logic [NIQ-1:0] head_valid;
  logic [NIQ-1:0] head_eligible;  // not blocked and not in Xoff
  port_t [NIQ-1:0] head_out;  // output port of the head packet
  route_t [NIQ-1:0] head_route;  // route after this switch's turn, output CAM key
  plen_t [NIQ-1:0] head_len;
  logic [NIQ-1:0] head_busy;  // a request of the queue is in the allocator
  logic grant_valid;  // head of grant_q granted, replaced from the next cycle
  iq_t grant_q;
  logic grant_discard;  // with grant_valid, the output was fenced, drop the head
  logic xfer_done;  // last beat of a granted packet left the input

  modport inq(
      output head_valid,
      output head_eligible,
      output head_out,
      output head_route,
      output head_len,
      input head_busy,
      input grant_valid,
      input grant_q,
      input grant_discard,
      output xfer_done
  );

  modport alloc(
      input head_valid,
      input head_eligible,
      input head_out,
      input head_route,
      input head_len,
      output head_busy,
      output grant_valid,
      output grant_q,
      output grant_discard,
      input xfer_done
  );
endinterface
