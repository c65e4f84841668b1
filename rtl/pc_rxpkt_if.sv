// Packet stream from the link receiver into the input queues.
interface pc_rxpkt_if;
  import pc_pkg::*;

  logic hdr_valid;  // header passed CRC, sequence and framing checks
  header_t hdr;  // stored form, route shifted and CRC regenerated
  route_t route_in;  // route as received, input CAM key
  port_t out_port;  // turn 0 of route_in
  logic hdr_resp_valid;  // exactly one cycle after hdr_valid
  logic hdr_accept;  // 0: packet refused, receiver discards and NAKs
  logic hdr_busy;  // with a refusal, an isolation queue bound, NAK with the busy bit
  logic data_valid;
  logic [WORD_W-1:0] data;
  logic end_valid;  // trailer, may come early on an aborted packet
  logic end_bad;
  logic [CRC32_W-1:0] end_crc;

  modport lrx(
      output hdr_valid,
      output hdr,
      output route_in,
      output out_port,
      input hdr_resp_valid,
      input hdr_accept,
      input hdr_busy,
      output data_valid,
      output data,
      output end_valid,
      output end_bad,
      output end_crc
  );

  modport inq(
      input hdr_valid,
      input hdr,
      input route_in,
      input out_port,
      output hdr_resp_valid,
      output hdr_accept,
      output hdr_busy,
      input data_valid,
      input data,
      input end_valid,
      input end_bad,
      input end_crc
  );

  modport mon(
      input hdr_valid,
      input hdr,
      input route_in,
      input out_port,
      input hdr_resp_valid,
      input hdr_accept,
      input hdr_busy,
      input data_valid,
      input data,
      input end_valid,
      input end_bad,
      input end_crc
  );
endinterface
