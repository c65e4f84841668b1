// Decoded receive-side link events for the transmitter, flow control and output queues.
interface pc_linkctl_if;
  import pc_pkg::*;

  // CONTROL WORDS RECEIVED
  logic cw_valid;  // good CRC, type other than IDLE, START, END, END_NULL
  cw_type_e cw_type;
  logic [CW_BODY_W-1:0] cw_body;

  // ACCEPTED PACKETS
  logic start_valid;  // header of a packet with the expected sequence accepted
  cred_t start_charge;  // sender's charge before this packet
  pkt_cells_t start_cells;

  // ACK AND NAK OWED
  lseq_t ack_seq;  // next expected sequence, the cumulative ACK value
  logic ack_req;  // an ACK carrying ack_seq is owed
  logic nak_req;  // a NAK carrying ack_seq is owed, takes precedence over ack_req
  logic nak_busy;  // with nak_req, the NAK carries the busy bit
  logic ack_sent;  // from the transmitter, an ACK went out last cycle
  logic nak_sent;  // from the transmitter, a NAK went out last cycle
  lseq_t sent_seq;  // sequence carried by that ACK or NAK
  logic sent_busy;  // busy bit carried by that NAK

  modport lrx(
      output cw_valid,
      output cw_type,
      output cw_body,
      output start_valid,
      output start_charge,
      output start_cells,
      output ack_seq,
      output ack_req,
      output nak_req,
      output nak_busy,
      input ack_sent,
      input nak_sent,
      input sent_seq,
      input sent_busy
  );

  modport ltx(
      input cw_valid,
      input cw_type,
      input cw_body,
      input ack_seq,
      input ack_req,
      input nak_req,
      input nak_busy,
      output ack_sent,
      output nak_sent,
      output sent_seq,
      output sent_busy
  );

  modport fc(
      input cw_valid,
      input cw_type,
      input cw_body,
      input start_valid,
      input start_charge,
      input start_cells
  );

  modport outq(input cw_valid, input cw_type, input cw_body);

  modport mon(
      input cw_valid,
      input cw_type,
      input cw_body,
      input start_valid,
      input start_charge,
      input start_cells,
      input ack_seq,
      input ack_req,
      input nak_req,
      input nak_busy,
      input ack_sent,
      input nak_sent,
      input sent_seq,
      input sent_busy
  );
endinterface
