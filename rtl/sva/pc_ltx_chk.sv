// Protocol and replay-buffer checks for pc_ltx.
module pc_ltx_chk
  import pc_pkg::*;
#(
    localparam int PTR_W = REPLAY_W + 1
) (
    input logic clk,
    input logic srst,
    input logic start_new,
    input pkt_cells_t cells,
    input logic replay_start,
    input pkt_cells_t replay_cells,
    input plen_t start_len,
    input cred_t tx_room,
    input logic [PTR_W-1:0] room_words,  // replay words not reserved
    input logic charge_pending,
    input logic ack_sent,
    input logic nak_sent,
    input logic write_word,  // payload words only
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] resv_ptr,
    input logic [PTR_W-1:0] retire_ptr,
    input lseq_t outstanding,
    input logic [3:0] seq_flags,  // registered sequence compares, then the same from the sequences
    input logic [3:0] seq_compares,
    input logic ack_valid,  // the ACK flags are read only with it
    input logic tx_busy,
    input logic rp_busy,
    input logic [6:0] packet_events,
    input logic ram_write,
    input logic [REPLAY_W-1:0] ram_write_addr,
    input logic ram_read,
    input logic [REPLAY_W-1:0] ram_read_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (srst);

  // ROOM AT PACKET START
  a_room_cells :
  assert property (start_new |-> CRED_W'(cells) <= tx_room);
  a_room_replay :
  assert property (replay_start |-> CRED_W'(replay_cells) <= tx_room);
  a_room_words :
  assert property (start_new |-> PTR_W'(start_len) + PTR_W'(1) <= room_words);

  // OWN CHARGES
  // The credit room shows a START two cycles later, so no START may follow one directly.
  a_own_charge :
  assert property (charge_pending |-> !(start_new || replay_start));

  // RATE LIMITS
  a_ack_gap :
  assert property (ack_sent |=> !ack_sent [* CTRL_MIN_GAP - 1]);
  a_nak_gap :
  assert property (nak_sent |=> !nak_sent [* CTRL_MIN_GAP - 1]);

  // REPLAY BUFFER
  a_resv_bound :
  assert property (resv_ptr - retire_ptr <= PTR_W'(REPLAY_WORDS));
  a_write_in_resv :
  assert property (wr_ptr - retire_ptr <= resv_ptr - retire_ptr);
  a_write_room :
  assert property (write_word |-> wr_ptr != resv_ptr);
  a_slots :
  assert property (outstanding <= LSEQ_W'(REPLAY_WORDS / 2));
  // The three flags of the ACK sequence follow a body that is unknown until the first control
  // word, so they are compared only when an ACK is read.
  a_seq_unacked :
  assert property (seq_flags[3] == seq_compares[3]);
  a_seq_flags :
  assert property (ack_valid |-> seq_flags[2:0] == seq_compares[2:0]);
  a_ram_no_conflict :
  assert property (!(ram_write && ram_read && ram_write_addr == ram_read_addr));

  // ONE PACKET WORD PER SLOT
  a_one_packet_word :
  assert property ($onehot0(packet_events));
  a_replay_alone :
  assert property (!(tx_busy && rp_busy));

endmodule

bind pc_ltx pc_ltx_chk u_pc_ltx_chk (
    .clk(clk),
    .srst(srst),
    .start_new(start_new),
    .cells(sk_cells),
    .replay_start(rp_send_start),
    .replay_cells(rp_cells),
    .start_len(in_len),
    .tx_room(link.tx_room),
    .room_words(PTR_W'(REPLAY_WORDS) - (resv_ptr - retire_ptr)),
    .charge_pending(link.charge_valid),
    .ack_sent(ctl.ack_sent),
    .nak_sent(ctl.nak_sent),
    .write_word(write_word && tx_state == TX_PAY),
    .wr_ptr(wr_ptr),
    .resv_ptr(resv_ptr),
    .retire_ptr(retire_ptr),
    .outstanding(next_seq - acked_seq),
    .seq_flags({unacked, ack_in_range, ack_at_base, ack_at_next}),
    .seq_compares({
      next_seq != acked_seq,
      ack_seq_q - acked_seq <= next_seq - acked_seq,
      ack_seq_q == acked_seq,
      ack_seq_q == next_seq
    }),
    .ack_valid(ack_valid_q),
    .tx_busy(tx_state != TX_IDLE),
    .rp_busy(!rp_idle),
    .packet_events({
      start_new,
      rp_send_start,
      take && on_line && tx_state != TX_DRAIN,
      end_go && on_line,
      send_charge,
      rb_pop,
      rp_send_end
    }),
    .ram_write(u_rbuf.write_valid),
    .ram_write_addr(u_rbuf.write_addr),
    .ram_read(u_rbuf.rd_valid),
    .ram_read_addr(u_rbuf.rd_addr)
);
