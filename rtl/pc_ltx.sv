// Link transmitter: control-word priority, packet framing, replay buffer and go-back-N.
module pc_ltx
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    output logic [WORD_W-1:0] tx_data_o,
    output logic tx_ctrl_o,
    pc_cfg_if.unit cfg,
    pc_fclink_if.ltx link,
    pc_linkctl_if.ltx ctl,
    pc_txpkt_if.ltx pkt,
    pc_stat_if.ltx stat,
    pc_err_if.src err
);

  import pc_crc_pkg::*;

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // CHECK FIELD OF A CONTROL WORD
  localparam int CHECKED_W = CW_TYPE_W + CW_BODY_W;

  function automatic logic [CRC16_W-1:0] seq_check(input lseq_t seq);
    return crc16_data_part(CHECKED_W'(seq) << BODY_SEQ_LSB);
  endfunction

  localparam int PTR_W = REPLAY_W + 1;  // replay word pointers with a wrap bit
  localparam int SLOT_W = REPLAY_W - 1;  // a packet takes two words at least
  localparam int GAP_W = $clog2(CTRL_MIN_GAP);
  localparam int TIMER_W = 16;
  localparam int CHECK_W = pc_secded_pkg::check_bits(WORD_W);

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_HDR,   // START sent, header word next
    TX_PAY,
    TX_END,   // last word taken, END or END_NULL next
    TX_DRAIN  // rest of a packet cut off by a sequence restart
  } tx_state_e;

  logic srst;
  assign srst = !rst_n_q || cfg.port_rst[PORT];

  logic on_line;
  logic start_open;  // neither START nor CHARGE goes out in the cycle the sequences restart
  logic retrain_req;
  logic retrain_seen;  // a retrain was asked for and flow control has not sent INIT since
  logic retrain_hold;

  // The word chosen with the retrain request high is on the line with phy_retrain_o, so the
  // link counts as down here from that cycle on.
  assign on_line = link.link_up && !retrain_req;
  assign start_open = on_line && !link.seq_restart;

  // RETRAIN HOLD
  // Flow control asks for INIT again only after the PHY has dropped and phy_retrain_o has
  // fallen. Until then only IDLE goes out, and a flow-control word in the skid is dropped like
  // a word lost with the link.
  always_ff @(posedge clk) begin
    if (srst) retrain_seen <= 1'b0;
    else if (retrain_req) retrain_seen <= 1'b1;
    else if (link.link_up || (link.cw_req && link.cw_type == CW_INIT)) retrain_seen <= 1'b0;
  end

  assign retrain_hold = retrain_req || retrain_seen;

  tx_state_e tx_state;
  lseq_t next_seq;  // sequence of the packet in progress or the next one
  lseq_t acked_seq;  // oldest unacknowledged sequence
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] resv_ptr;  // end of the words promised to the packet in progress
  logic [PTR_W-1:0] retire_ptr;
  logic [PTR_W-1:0] pkt_start_ptr;
  logic rp_pending;
  logic rp_idle;
  logic rp_charging;
  logic rp_waiting;  // replayed header seen, waiting for its START
  logic rb_broken;  // a replay word had a double error, nothing starts until the link drops

  // WORD SKIDS
  logic cw_pop;
  logic cw_head_valid;
  cw_type_e cw_head_type;
  logic [CW_BODY_W-1:0] cw_head_body;
  logic sk_push;
  logic sk_pop;
  logic sk_valid;
  logic [WORD_W-1:0] sk_data;
  logic sk_eop;
  logic sk_bad;
  logic [CRC32_W-1:0] sk_crc;
  logic head_sop;  // header flag and cells of the skid head
  pkt_cells_t head_cells;

  pc_ltx_skid u_skids (
      .clk          (clk),
      .srst         (srst),
      .cw_req       (link.cw_req),
      .cw_type      (link.cw_type),
      .cw_body      (link.cw_body),
      .cw_ready     (link.cw_ready),
      .cw_pop       (cw_pop),
      .cw_head_valid(cw_head_valid),
      .cw_head_type (cw_head_type),
      .cw_head_body (cw_head_body),
      .pkt_valid    (pkt.valid),
      .pkt_data     (pkt.data),
      .pkt_sop      (pkt.sop),
      .pkt_cells    (pkt.cells),
      .pkt_eop      (pkt.eop),
      .pkt_bad      (pkt.bad),
      .pkt_crc      (pkt.crc),
      .sk_ready     (pkt.ready),
      .sk_push      (sk_push),
      .sk_pop       (sk_pop),
      .sk_valid     (sk_valid),
      .sk_data      (sk_data),
      .sk_eop       (sk_eop),
      .sk_bad       (sk_bad),
      .sk_crc       (sk_crc),
      .head_sop     (head_sop),
      .head_cells   (head_cells)
  );

  // CONTROL WORD PRIORITY
  logic [GAP_W-1:0] nak_gap;
  logic [GAP_W-1:0] ack_gap;
  logic nak_open;  // nak_gap has run out
  logic send_nak;
  logic send_ack;
  logic merge_credit;
  logic send_fc;
  logic slot_free;

  assign send_nak = on_line && ctl.nak_req && nak_open;
  assign send_ack = on_line && !send_nak && ctl.ack_req && (ack_gap == '1);
  assign merge_credit = send_ack && cw_head_valid && (cw_head_type == CW_CREDIT);
  assign send_fc = !send_nak && !send_ack && cw_head_valid;
  assign slot_free = !send_nak && !send_ack && !send_fc;
  assign cw_pop = send_fc || merge_credit;

  // The report comes a cycle after the word was chosen, so the receiver checks the values
  // reported here against what it owes before it clears a request.
  always_ff @(posedge clk) begin
    if (srst) begin
      ctl.ack_sent <= 1'b0;
      ctl.nak_sent <= 1'b0;
    end else begin
      ctl.ack_sent <= send_ack;
      ctl.nak_sent <= send_nak;
    end
  end

  always_ff @(posedge clk) begin
    ctl.sent_seq  <= ctl.ack_seq;
    ctl.sent_busy <= ctl.nak_busy;
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      nak_gap  <= '1;
      ack_gap  <= '1;
      nak_open <= 1'b1;
    end else begin
      if (send_nak) nak_gap <= '0;
      else if (!nak_open) nak_gap <= nak_gap + GAP_W'(1);
      nak_open <= !send_nak && (nak_open || nak_gap == GAP_W'(CTRL_MIN_GAP - 2));
      if (send_ack) ack_gap <= '0;
      else if (ack_gap != '1) ack_gap <= ack_gap + GAP_W'(1);
    end
  end

  // FIRST TRANSMISSION
  plen_t in_len;
  logic rp_busy;
  logic rp_busy_live;  // rp_busy on a live link
  logic replay_due;
  logic replay_due_live;
  logic rp_start_ready;
  logic start_new;
  logic in_packet;
  logic take;
  logic cut_off;  // the link went down during the packet in progress
  logic quiet;  // packet words are taken without being sent
  logic end_go;
  logic end_good;
  logic end_null;
  logic pkt_bad;
  logic [CRC32_W-1:0] pkt_crc;
  plen_t pkt_len;

  assign in_len = sk_data[ROUTE_W+:PLEN_W];
  assign rp_busy = !rp_idle || rp_pending || replay_due;
  assign rp_busy_live = !rp_idle || rp_pending || replay_due_live;
  // Replays charge credits too, so the room that pc_outq saw at head select is checked again
  // before START. The room shows a START's charge two cycles later, so no START follows one
  // directly. Packets are three words apart at least, so this never costs a cycle.
  assign start_new = (tx_state == TX_IDLE) && start_open && slot_free && !rp_busy && !rb_broken &&
      sk_valid && head_sop && !link.charge_valid && (cred_t'(head_cells) <= link.tx_room);

  // Once the link has gone down, the rest of the packet in progress fills the replay buffer
  // without being sent, even after the link is back, so a resumed link replays it whole.
  always_ff @(posedge clk) begin
    if (srst || tx_state == TX_IDLE) cut_off <= 1'b0;
    else if (!on_line) cut_off <= 1'b1;
  end

  assign quiet = !on_line || cut_off;
  assign in_packet = tx_state inside {TX_HDR, TX_PAY, TX_DRAIN};
  assign take = sk_valid && in_packet && (slot_free || quiet);
  assign sk_pop = take;
  assign end_go = (tx_state == TX_END) && (slot_free || quiet);
  assign end_good = end_go && !pkt_bad;
  assign end_null = end_go && pkt_bad;

  always_ff @(posedge clk) begin
    if (srst) begin
      tx_state <= TX_IDLE;
    end else if (link.seq_restart) begin
      tx_state <= (in_packet && !(take && sk_eop)) ? TX_DRAIN : TX_IDLE;
    end else begin
      unique case (tx_state)
        TX_IDLE:  if (start_new) tx_state <= TX_HDR;
        TX_HDR:   if (take) tx_state <= TX_PAY;
        TX_PAY:   if (take && sk_eop) tx_state <= TX_END;
        TX_END:   if (end_go) tx_state <= TX_IDLE;
        TX_DRAIN: if (take && sk_eop) tx_state <= TX_IDLE;
        default:  tx_state <= TX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take && tx_state == TX_HDR) pkt_len <= in_len;
    if (take && sk_eop) begin
      pkt_bad <= sk_bad;
      pkt_crc <= sk_crc;
    end
  end

  // REPLAY BUFFER POINTERS
  logic ack_valid_q;
  logic ack_busy_q;
  lseq_t ack_seq_q;
  logic write_word;
  logic ack_apply;
  logic [PTR_W-1:0] ack_ptr;

  logic [PTR_W-1:0] resv_next;
  lseq_t next_seq_next;
  lseq_t acked_seq_next;
  logic [CRC16_W-1:0] next_seq_check;  // check share of next_seq in a START body

  assign write_word = take && (tx_state inside {TX_HDR, TX_PAY});

  // A nullified packet gives its words back and its sequence is reused
  always_comb begin
    resv_next = resv_ptr;
    if (srst || link.seq_restart) resv_next = '0;
    else if (end_null) resv_next = pkt_start_ptr;
    else if (end_good) resv_next = wr_ptr;
    else if (write_word && tx_state == TX_HDR) resv_next = wr_ptr + PTR_W'(1) + PTR_W'(in_len);
  end

  always_comb begin
    next_seq_next = next_seq;
    if (srst || link.seq_restart) next_seq_next = '0;
    else if (end_good) next_seq_next = next_seq + LSEQ_W'(1);
  end

  always_comb begin
    acked_seq_next = acked_seq;
    if (srst || link.seq_restart) acked_seq_next = '0;
    else if (ack_apply) acked_seq_next = ack_seq_q;
  end

  // The check share follows next_seq. Both values are formed ahead and END only selects.
  always_ff @(posedge clk) begin
    if (srst || link.seq_restart) next_seq_check <= seq_check('0);
    else if (end_good) next_seq_check <= seq_check(next_seq + LSEQ_W'(1));
  end

  always_ff @(posedge clk) begin
    resv_ptr  <= resv_next;
    next_seq  <= next_seq_next;
    acked_seq <= acked_seq_next;
    if (srst || link.seq_restart) begin
      wr_ptr <= '0;
      retire_ptr <= '0;
      pkt_start_ptr <= '0;
    end else begin
      if (write_word) wr_ptr <= wr_ptr + PTR_W'(1);
      if (write_word && tx_state == TX_HDR) pkt_start_ptr <= wr_ptr;

      if (end_null) wr_ptr <= pkt_start_ptr;

      if (ack_apply) retire_ptr <= ack_ptr;
    end
  end

  // PACKET TABLES AND RECEIVED ACK AND NAK
  logic unacked;  // next_seq differs from acked_seq
  logic ack_at_next;  // ack_seq_q equals next_seq
  logic progress;
  logic nak_apply;
  logic crc_lookup;
  lseq_t rp_seq;
  logic [CRC16_W-1:0] rp_seq_check;  // check share of rp_seq in a START body
  logic [CRC32_W-1:0] rp_crc;

  pc_ltx_ack #(
      .PTR_W(PTR_W)
  ) u_ack (
      .clk        (clk),
      .srst       (srst),
      .seq_restart(link.seq_restart),
      .tx_end     (tx_state == TX_END),
      .end_good   (end_good),
      .next_seq   (next_seq),
      .acked_seq  (acked_seq),
      .wr_ptr     (wr_ptr),
      .pkt_crc    (pkt_crc),
      .cw_valid   (ctl.cw_valid),
      .cw_type    (ctl.cw_type),
      .cw_body    (ctl.cw_body),
      .ack_valid_q(ack_valid_q),
      .ack_busy_q (ack_busy_q),
      .ack_seq_q  (ack_seq_q),
      .ack_apply  (ack_apply),
      .ack_ptr    (ack_ptr),
      .unacked    (unacked),
      .ack_at_next(ack_at_next),
      .progress   (progress),
      .nak_apply  (nak_apply),
      .crc_lookup (crc_lookup),
      .replay_slot(rp_seq[SLOT_W-1:0]),
      .rp_crc     (rp_crc)
  );

  // REPLAY
  logic ack_timeout;
  logic rp_start;
  logic rp_send_start;
  logic rp_send_end;
  logic rp_slot;
  logic [REPLAY_W-1:0] rb_rd_addr;
  plen_t rp_len;
  logic rb_rd_valid;
  logic rb_rd_ready;
  logic rb_head_valid;
  logic [WORD_W-1:0] rb_head_data;
  logic rb_head_dbe;
  logic rb_pop;
  logic rb_pop_ready;
  logic rp_end_ready;
  logic rb_err_sbe;
  logic rb_err_dbe;
  logic [REPLAY_W-1:0] rb_err_addr;
  logic [CHECK_W-1:0] rb_err_syndrome;
  pkt_cells_t rp_cells;

  assign crc_lookup = rp_send_start;

  pc_ltx_replay #(
      .PTR_W  (PTR_W),
      .TIMER_W(TIMER_W)
  ) u_replay (
      .clk            (clk),
      .srst           (srst),
      .on_line        (on_line),
      .start_open     (start_open),
      .slot_free      (slot_free),
      .seq_restart    (link.seq_restart),
      .resume         (link.resume),
      .charge_valid   (link.charge_valid),
      .tx_room        (link.tx_room),
      .timeout_cycles (cfg.ack_timeout),
      .retrain_limit  (cfg.retrain_limit),
      .tx_idle        (tx_state == TX_IDLE),
      .next_seq       (next_seq),
      .acked_seq      (acked_seq),
      .wr_ptr         (wr_ptr),
      .retire_ptr     (retire_ptr),
      .unacked        (unacked),
      .ack_valid_q    (ack_valid_q),
      .ack_busy_q     (ack_busy_q),
      .ack_at_next    (ack_at_next),
      .progress       (progress),
      .nak_apply      (nak_apply),
      .rb_rd_ready    (rb_rd_ready),
      .rb_head_valid  (rb_head_valid),
      .rb_head_len    (rb_head_data[ROUTE_W+:PLEN_W]),
      .rb_head_dbe    (rb_head_dbe),
      .replay_due     (replay_due),
      .replay_due_live(replay_due_live),
      .ack_timeout    (ack_timeout),
      .retrain_req    (retrain_req),
      .rb_broken      (rb_broken),
      .rp_pending     (rp_pending),
      .rp_start       (rp_start),
      .rp_idle        (rp_idle),
      .rp_charging    (rp_charging),
      .rp_waiting     (rp_waiting),
      .rp_slot        (rp_slot),
      .rp_send_start  (rp_send_start),
      .rp_start_ready (rp_start_ready),
      .rp_send_end    (rp_send_end),
      .rp_cells       (rp_cells),
      .rp_len         (rp_len),
      .rp_seq         (rp_seq),
      .rp_seq_check   (rp_seq_check),
      .rb_rd_valid    (rb_rd_valid),
      .rb_rd_addr     (rb_rd_addr),
      .rb_pop         (rb_pop),
      .rb_pop_ready   (rb_pop_ready),
      .rp_end_ready   (rp_end_ready)
  );

  assign link.retrain_req = retrain_req;
  assign link.restart_req = rb_broken;

  // REPLAY BUFFER
  pc_ltx_rbuf u_rbuf (
      .clk         (clk),
      .srst        (srst),
      .wr_valid    (write_word),
      .wr_addr     (wr_ptr[REPLAY_W-1:0]),
      .wr_data     (sk_data),
      .flush       (rp_idle),
      .rd_valid    (rb_rd_valid),
      .rd_addr     (rb_rd_addr),
      .rd_ready    (rb_rd_ready),
      .head_valid  (rb_head_valid),
      .head_data   (rb_head_data),
      .head_dbe    (rb_head_dbe),
      .pop         (rb_pop),
      .err_sbe     (rb_err_sbe),
      .err_dbe     (rb_err_dbe),
      .err_addr    (rb_err_addr),
      .err_syndrome(rb_err_syndrome)
  );

  // OUTPUT WORD
  logic send_start;
  pkt_cells_t start_cells;

  assign send_start  = start_new || rp_send_start;
  assign start_cells = rp_send_start ? rp_cells : head_cells;

  pc_ltx_out #(
      .TIMER_W(TIMER_W)
  ) u_out (
      .clk           (clk),
      .srst          (srst),
      .tx_data_o     (tx_data_o),
      .tx_ctrl_o     (tx_ctrl_o),
      .on_line       (on_line),
      .retrain_hold  (retrain_hold),
      .start_open    (start_open),
      .seq_restart   (link.seq_restart),
      .charge_valid  (link.charge_valid),
      .tx_room       (link.tx_room),
      .tx_charge     (link.tx_charge),
      .refresh_cycles(cfg.refresh_cycles),
      .ack_seq       (ctl.ack_seq),
      .nak_busy      (ctl.nak_busy),
      .send_nak      (send_nak),
      .send_ack      (send_ack),
      .cw_head_valid (cw_head_valid),
      .cw_head_type  (cw_head_type),
      .cw_head_body  (cw_head_body),
      .tx_idle       (tx_state == TX_IDLE),
      .tx_words      (tx_state inside {TX_HDR, TX_PAY} && !cut_off),
      .tx_end        (tx_state == TX_END && !cut_off),
      .sk_valid      (sk_valid),
      .sk_data       (sk_data),
      .head_sop      (head_sop),
      .head_cells    (head_cells),
      .next_seq      (next_seq),
      .next_seq_check(next_seq_check),
      .pkt_bad       (pkt_bad),
      .pkt_crc       (pkt_crc),
      .send_start    (send_start),
      .rb_broken     (rb_broken),
      .rp_busy_live  (rp_busy_live),
      .rp_slot       (rp_slot),
      .rp_charging   (rp_charging),
      .rp_waiting    (rp_waiting),
      .rp_start_ready(rp_start_ready),
      .rp_end_ready  (rp_end_ready),
      .rp_cells      (rp_cells),
      .rp_seq        (rp_seq),
      .rp_seq_check  (rp_seq_check),
      .rp_crc        (rp_crc),
      .rb_pop_ready  (rb_pop_ready),
      .rb_head_data  (rb_head_data)
  );


  // CHARGE TO FLOW CONTROL
  // Registered, so flow control sees the charge with the START on tx_data_o
  always_ff @(posedge clk) begin
    if (srst) link.charge_valid <= 1'b0;
    else link.charge_valid <= send_start;
  end

  always_ff @(posedge clk) begin
    link.charge_cells <= start_cells;
  end

  // ROOMS OFFERED TO THE OUTPUT QUEUES
  pc_ltx_room #(
      .PTR_W(PTR_W)
  ) u_room (
      .clk          (clk),
      .srst         (srst),
      .sk_push      (sk_push),
      .pkt_sop      (pkt.sop),
      .pkt_cells    (pkt.cells),
      .arrive_len   (pkt.data[ROUTE_W+:PLEN_W]),
      .take         (take),
      .head_sop     (head_sop),
      .in_len       (in_len),
      .resv_ptr     (resv_ptr),
      .retire_ptr   (retire_ptr),
      .tx_room      (link.tx_room),
      .charge_valid (link.charge_valid),
      .charge_cells (link.charge_cells),
      .rp_send_start(rp_send_start),
      .rp_waiting   (rp_waiting),
      .rp_cells     (rp_cells),
      .room_cells   (pkt.room_cells),
      .room_words   (pkt.room_words)
  );

  // STATISTICS AND ERRORS
  always_ff @(posedge clk) begin
    if (srst) begin
      stat.tx_pkt <= 1'b0;
      stat.tx_replay <= 1'b0;
      err.ev.valid <= 1'b0;
    end else begin
      stat.tx_pkt <= (end_go && !quiet) || rp_send_end;
      stat.tx_replay <= rp_start;
      err.ev.valid <= rb_err_dbe || rb_err_sbe || ack_timeout || nak_apply;
    end
  end

  always_ff @(posedge clk) begin
    stat.tx_len <= rp_send_end ? rp_len : pkt_len;
    err.ev.unit <= UNIT_LTX;
    err.ev.syndrome <= ERR_SYND_W'(rb_err_syndrome);
    if (rb_err_dbe) begin
      err.ev.code <= ERR_REPLAY_DBE;
      err.ev.addr <= ERR_ADDR_W'(rb_err_addr);
    end else if (rb_err_sbe) begin
      err.ev.code <= ERR_REPLAY_SBE;
      err.ev.addr <= ERR_ADDR_W'(rb_err_addr);
    end else if (ack_timeout) begin
      err.ev.code <= ERR_ACK_TIMEOUT;
      err.ev.addr <= ERR_ADDR_W'(acked_seq);
    end else begin
      err.ev.code <= ERR_NAK_RX;
      err.ev.addr <= ERR_ADDR_W'(ack_seq_q);
    end
  end

endmodule
