// Protocol checks for pc_lrx.
module pc_lrx_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic srst,
    input logic hdr_valid,
    input header_t hdr,
    input route_t route_in,
    input port_t out_port,
    input logic hdr_resp_valid,
    input logic hdr_accept,
    input logic data_valid,
    input logic end_valid,
    input logic start_valid,
    input lseq_t ack_seq,
    input logic seq_restart,
    input logic link_up,
    input logic ack_req,
    input logic nak_req,
    input logic nak_busy,
    input logic nak_sent,
    input lseq_t sent_seq,
    input logic sent_busy,
    input logic nak_mode,
    input logic owe_nak,
    input logic owe_ack,
    input logic in_skip,
    input logic discard_pair,
    input logic discard_carry,
    input logic in_payload,
    input plen_t pkt_len,
    input logic [PLEN_W:0] pkt_count
);

  import pc_crc_pkg::*;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (srst);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // Track the packet that inq accepted and that has not ended yet
  logic open;

  always_ff @(posedge clk) begin
    if (srst) open <= 1'b0;
    else if (end_valid || (hdr_resp_valid && !hdr_accept)) open <= 1'b0;
    else if (hdr_resp_valid && hdr_accept) open <= 1'b1;
  end

  // OUTPUT STREAM
  a_one_event :
  assert property ($onehot0({hdr_valid, data_valid, end_valid}));
  a_start_with_hdr :
  assert property (start_valid == hdr_valid);
  a_resp_follows :
  assert property (!srst && hdr_valid |=> hdr_resp_valid);
  a_no_stray_resp :
  assert property (hdr_resp_valid |-> $past(hdr_valid));
  a_hdr_after_end :
  assert property (hdr_valid |-> !open || end_valid);
  a_beats_bounded :
  assert property (in_payload |-> pkt_count <= (PLEN_W + 1)'(pkt_len));

  // ROUTE CONSUMPTION
  a_route_shift :
  assert property (hdr_valid |->
      hdr.route == {TURN_W'(0), route_in[ROUTE_W-1:TURN_W]} && out_port == route_in[TURN_W-1:0]);
  a_hdr_crc :
  assert property (hdr_valid |-> hdr.crc == crc16(hdr[CRC16_DATA_W-1:0]));
  a_hdr_len :
  assert property (hdr_valid |-> hdr.len != '0 && hdr.len <= PLEN_W'(MAX_PLEN));

  // SEQUENCE
  // A reset may last one cycle, so the first cycle after it is not compared with the cycle
  // before.
  a_seq_step :
  assert property (!$past(
      srst
  ) |-> ack_seq == $past(
      ack_seq
  ) || ack_seq == $past(
      ack_seq
  ) + LSEQ_W'(1) || (ack_seq == '0 && $past(
      seq_restart
  )));
  // A NAK owed stays owed until one with its busy bit is sent, also past the START that ends
  // the discarding, and that NAK clears it whatever E it carried
  a_nak_kept :
  assert property (!srst && nak_req && link_up && !seq_restart &&
      !(nak_sent && sent_busy == nak_busy) |=> nak_req);
  a_nak_done :
  assert property (!srst && nak_req && link_up && !seq_restart && nak_sent &&
      sent_busy == nak_busy && !owe_nak |=> !nak_req);
  // A NAK that left with an older E, or an ACK reason in the cycle of its report, leaves an
  // ACK owed
  a_ack_after_nak :
  assert property (!srst && nak_req && !seq_restart && nak_sent && sent_busy == nak_busy &&
      !owe_nak && (sent_seq != ack_seq || owe_ack) |=> ack_req);
  a_discard_skips :
  assert property (nak_mode |-> in_skip);
  a_nak_drops_ack :
  assert property (nak_req |-> !ack_req);

  // DISCARD COUNT
  a_discard_carry :
  assert property (discard_pair |-> !discard_carry);

endmodule

bind pc_lrx pc_lrx_chk u_pc_lrx_chk (
    .clk           (clk),
    .srst          (srst),
    .hdr_valid     (pkt.hdr_valid),
    .hdr           (pkt.hdr),
    .route_in      (pkt.route_in),
    .out_port      (pkt.out_port),
    .hdr_resp_valid(pkt.hdr_resp_valid),
    .hdr_accept    (pkt.hdr_accept),
    .data_valid    (pkt.data_valid),
    .end_valid     (pkt.end_valid),
    .start_valid   (ctl.start_valid),
    .ack_seq       (ctl.ack_seq),
    .seq_restart   (link.seq_restart),
    .link_up       (link.link_up),
    .ack_req       (ctl.ack_req),
    .nak_req       (ctl.nak_req),
    .nak_busy      (ctl.nak_busy),
    .nak_sent      (ctl.nak_sent),
    .sent_seq      (ctl.sent_seq),
    .sent_busy     (ctl.sent_busy),
    .nak_mode      (nak_mode),
    .owe_nak       (owe_nak),
    .owe_ack       (owe_ack),
    .in_skip       (state == RX_SKIP),
    .discard_pair  (discard_pair),
    .discard_carry (discard_carry),
    .in_payload    (state == RX_PAY),
    .pkt_len       (pkt_len),
    .pkt_count     (pkt_count)
);
