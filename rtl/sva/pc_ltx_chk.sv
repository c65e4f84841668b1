// Protocol and replay-buffer checks for pc_ltx.
module pc_ltx_chk
  import pc_pkg::*;
#(
    localparam int PTR_W = REPLAY_W + 1
) (
    input logic clk,
    input logic srst,
    input cw_type_e tx_type,  // type field of the word on tx_data_o
    input logic tx_ctrl,
    input logic on_line,
    input logic retrain_hold,  // the retrain request, or a retrain not yet followed by INIT
    input logic replay_begin,  // the replay sequencer leaves RP_OFF
    input logic replay_pending,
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
    input logic [REPLAY_W-1:0] ram_read_addr,
    input logic skid_push,
    input logic skid_write_ptr,
    input logic skid_read_ptr,
    input logic skid_valid,
    input logic arrive_sop,
    input logic arrive_header,  // pkt.sop, with skid_push
    input pkt_cells_t arrive_cells,
    input logic [PTR_W-1:0] arrive_words,
    input logic head_sop,
    input pkt_cells_t head_cells,
    input logic header_taken,
    input logic [PTR_W-1:0] head_words,
    input pkt_cells_t charge_cells,
    input logic replay_waiting,
    input cred_t own_cells,
    input logic [PTR_W-1:0] own_words,
    input cred_t room_cells,
    input logic [PTR_W-1:0] room_words_offered,
    input logic [15:0] ack_timer,
    input logic [15:0] ack_timeout_cycles,
    input logic ack_timer_reached,
    input logic [15:0] charge_timer,
    input logic [15:0] refresh_cycles,
    input logic charge_tick,
    input logic crc_lookup,
    input logic crc_table_write,
    input logic crc_slots_equal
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

  // SKID HEAD COPY
  // The header flag and cells of each skid entry, kept by the skid's own pointers
  logic [PKT_CELLS_W:0] skid_fields[2];

  always_ff @(posedge clk) begin
    if (skid_push) skid_fields[skid_write_ptr] <= {arrive_header, arrive_cells};
  end

  a_skid_head :
  assert property (skid_valid |-> {head_sop, head_cells} == skid_fields[skid_read_ptr]);

  // OWN CELLS AND WORDS
  // Counted here the direct way, from arrival to START and to the take of the header
  cred_t arrived_cells;
  logic [PTR_W-1:0] arrived_words;

  always_ff @(posedge clk) begin
    if (srst) begin
      arrived_cells <= '0;
      arrived_words <= '0;
    end else begin
      arrived_cells <= arrived_cells + (arrive_sop ? CRED_W'(arrive_cells) : '0) -
          (start_new ? CRED_W'(cells) : '0);
      arrived_words <= arrived_words + (arrive_sop ? arrive_words : '0) -
          (header_taken ? head_words : '0);
    end
  end

  a_own_cells :
  assert property (own_cells == arrived_cells + (charge_pending ? CRED_W'(charge_cells) : '0) +
                   (replay_waiting ? CRED_W'(replay_cells) : '0));
  a_own_words :
  assert property (own_words == (resv_ptr - retire_ptr) + arrived_words);

  // ROOMS OFFERED
  // The rooms follow from the own counts and the credit room of the cycle before
  function automatic cred_t clamp_cells(input logic [CRED_W:0] spare);
    return spare[CRED_W] ? '0 : spare[CRED_W-1:0];
  endfunction

  function automatic logic [PTR_W-1:0] clamp_words(input logic [PTR_W:0] spare);
    return spare[PTR_W] ? '0 : spare[PTR_W-1:0];
  endfunction

  cred_t room_cells_due;
  logic [PTR_W-1:0] room_words_due;

  always_ff @(posedge clk) begin
    room_cells_due <= clamp_cells(
        {1'b0, tx_room} - {1'b0, own_cells} - (arrive_sop ? (CRED_W + 1)'(arrive_cells) : '0)
    );
    room_words_due <= clamp_words(
        (PTR_W + 1)'(REPLAY_WORDS) - {1'b0, own_words} - (arrive_sop ? {1'b0, arrive_words} : '0)
    );
  end

  // The antecedent samples the reset, so that the cycle after a reset is not checked
  a_room_offered :
  assert property (!srst |=> room_cells == room_cells_due);
  a_room_words_offered :
  assert property (!srst |=> room_words_offered == room_words_due);

  // TIMER COMPARES
  // Registered with their timers, so they hold whenever the limit did not change
  logic [15:0] ack_timeout_last;
  logic [15:0] refresh_last;

  always_ff @(posedge clk) begin
    ack_timeout_last <= ack_timeout_cycles;
    refresh_last <= refresh_cycles;
  end

  a_ack_timer :
  assert property (ack_timeout_cycles == ack_timeout_last |->
                   ack_timer_reached == (ack_timer >= ack_timeout_cycles));
  a_charge_tick :
  assert property (refresh_cycles == refresh_last |->
                   charge_tick == (refresh_cycles != '0 && charge_timer >= refresh_cycles));

  // The CRC table entry of a packet is written a cycle after its END, long before a replay
  // of it can start.
  a_crc_table_written :
  assert property (!(crc_lookup && crc_table_write && crc_slots_equal));

  // ONE REPLAY PER REQUEST
  // No reason for a replay may arrive in the cycle a replay starts, where it would start a
  // second one from the same sequence.
  a_replay_once :
  assert property (replay_begin |=> !replay_pending);

  // FRAMING ON THE LINE
  // A word chosen while the link is down closes the packet on the line, as at the receiver
  logic line_up;  // the word on tx_data_o was chosen on a live link
  logic line_open;

  always_ff @(posedge clk) begin
    if (srst) begin
      line_up   <= 1'b0;
      line_open <= 1'b0;
    end else begin
      line_up <= on_line;
      if (!line_up) line_open <= 1'b0;
      else if (tx_ctrl && tx_type == CW_START) line_open <= 1'b1;
      else if (tx_ctrl && tx_type inside {CW_END, CW_END_NULL}) line_open <= 1'b0;
    end
  end

  a_data_in_packet :
  assert property (line_up && !tx_ctrl |-> line_open);
  a_end_in_packet :
  assert property (line_up && tx_ctrl && tx_type inside {CW_END, CW_END_NULL} |-> line_open);
  a_start_outside_packet :
  assert property (line_up && tx_ctrl && tx_type == CW_START |-> !line_open);

  // IDLE WHILE RETRAINING
  a_retrain_idle :
  assert property (retrain_hold |=> tx_ctrl && tx_type == CW_IDLE);

  // ONE PACKET WORD PER SLOT
  a_one_packet_word :
  assert property ($onehot0(packet_events));
  a_replay_alone :
  assert property (!(tx_busy && rp_busy));

endmodule

bind pc_ltx pc_ltx_chk u_pc_ltx_chk (
    .clk(clk),
    .srst(srst),
    .tx_type(cw_type_e'(tx_data_o[CW_BODY_W+:CW_TYPE_W])),
    .tx_ctrl(tx_ctrl_o),
    .on_line(on_line),
    .retrain_hold(retrain_req || retrain_seen),
    .replay_begin(rp_start),
    .replay_pending(rp_pending),
    .start_new(start_new),
    .cells(head_cells),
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
    .seq_flags({unacked, u_ack.ack_in_range, u_ack.ack_at_base, ack_at_next}),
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
      take && !quiet && tx_state != TX_DRAIN,
      end_go && !quiet,
      u_out.send_charge,
      rb_pop,
      rp_send_end
    }),
    .ram_write(u_rbuf.write_valid),
    .ram_write_addr(u_rbuf.write_addr),
    .ram_read(u_rbuf.rd_valid),
    .ram_read_addr(u_rbuf.rd_addr),
    .skid_push(sk_push),
    .skid_write_ptr(u_skids.u_skid.write_ptr),
    .skid_read_ptr(u_skids.u_skid.read_ptr),
    .skid_valid(sk_valid),
    .arrive_sop(u_room.arrive_sop),
    .arrive_header(pkt.sop),
    .arrive_cells(pkt.cells),
    .arrive_words(u_room.arrive_words),
    .head_sop(head_sop),
    .head_cells(head_cells),
    .header_taken(take && head_sop),
    .head_words(u_room.head_words),
    .charge_cells(link.charge_cells),
    .replay_waiting(rp_waiting),
    .own_cells(cred_t'(u_room.own_cells)),
    .own_words(u_room.own_words),
    .room_cells(pkt.room_cells),
    .room_words_offered(pkt.room_words),
    .ack_timer(u_replay.ack_timer),
    .ack_timeout_cycles(cfg.ack_timeout),
    .ack_timer_reached(u_replay.timer_reached),
    .charge_timer(u_out.charge_timer),
    .refresh_cycles(cfg.refresh_cycles),
    .charge_tick(u_out.charge_tick),
    .crc_lookup(crc_lookup),
    .crc_table_write(u_ack.table_write),
    .crc_slots_equal(u_ack.table_slot == rp_seq[SLOT_W-1:0])
);
