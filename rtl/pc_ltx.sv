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

  // CHECK FIELD OF A CONTROL WORD
  localparam int CHECKED_W = CW_TYPE_W + CW_BODY_W;
  localparam logic [CRC16_W-1:0] ZERO_CHECK = crc16_ctrl('0);
  localparam logic [CRC16_W-1:0] START_CHECK = crc16_ctrl({CW_START, CW_BODY_W'(0)});
  localparam logic [CRC16_W-1:0] CHARGE_CHECK = crc16_ctrl({CW_CHARGE, CW_BODY_W'(0)});

  function automatic logic [CRC16_W-1:0] check_field(input logic [CHECKED_W-1:0] word);
    return ZERO_CHECK ^ crc16_data_part(word);
  endfunction

  function automatic logic [CRC16_W-1:0] seq_check(input lseq_t seq);
    return crc16_data_part(CHECKED_W'(seq) << BODY_SEQ_LSB);
  endfunction

  localparam int PTR_W = REPLAY_W + 1;  // replay word pointers with a wrap bit
  localparam int SLOT_W = REPLAY_W - 1;  // a packet takes two words at least
  localparam int SLOTS = 2 ** SLOT_W;
  localparam int GAP_W = $clog2(CTRL_MIN_GAP);
  localparam int TIMER_W = 16;
  localparam int CHECK_W = pc_secded_pkg::check_bits(WORD_W);
  localparam int SKID_DEPTH = 2;
  localparam int SKID_CW = $clog2(SKID_DEPTH + 1);
  localparam int SKID_W = WORD_W + 2 + CRC32_W;
  localparam int CW_W = CW_TYPE_W + CW_BODY_W;
  localparam int OWN_W = PKT_CELLS_W + 2;  // cells held here, at most a few packets

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_HDR,   // START sent, header word next
    TX_PAY,
    TX_END,   // last word taken, END or END_NULL next
    TX_DRAIN  // rest of a packet cut off by a sequence restart
  } tx_state_e;

  logic srst;
  assign srst = !rst_n || cfg.port_rst[PORT];

  logic on_line;
  logic start_open;  // neither START nor CHARGE goes out in the cycle the sequences restart

  assign on_line = link.link_up;
  assign start_open = on_line && !link.seq_restart;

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

  // FLOW-CONTROL WORD SKID
  // Flow control hands its words over on a registered ready, and the word it hands over keeps
  // the value of that cycle. It goes out from here after NAK and ACK.
  logic cw_push;
  logic cw_pop;
  logic cw_ready;
  logic cw_empty;
  logic cw_head_valid;
  cw_type_e cw_head_type;
  logic [CW_BODY_W-1:0] cw_head_body;
  logic [SKID_CW-1:0] cw_count;
  logic [SKID_CW-1:0] cw_count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cw_full;  // the registered ready keeps pushes off a full skid
  /* verilator lint_on UNUSEDSIGNAL */

  assign cw_push = link.cw_req && cw_ready;
  assign cw_head_valid = !cw_empty;

  pc_fifo #(
      .WIDTH(CW_W),
      .DEPTH(SKID_DEPTH)
  ) u_cw_skid (
      .clk      (clk),
      .rst_n    (!srst),
      .clear    (1'b0),
      .push     (cw_push),
      .push_data({link.cw_type, link.cw_body}),
      .full     (cw_full),
      .pop      (cw_pop),
      .pop_data ({cw_head_type, cw_head_body}),
      .empty    (cw_empty),
      .count    (cw_count)
  );

  assign cw_count_next = cw_count + SKID_CW'(cw_push) - SKID_CW'(cw_pop);

  always_ff @(posedge clk) begin
    if (srst) cw_ready <= 1'b0;
    else cw_ready <= cw_count_next < SKID_CW'(SKID_DEPTH);
  end

  assign link.cw_ready = cw_ready;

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

  // The receiver clears an owed ACK or NAK only when the value reported here is still the one
  // it owes, because the report comes a cycle after the word was chosen.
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

  // PACKET WORD SKID
  // Words from the output queues land here against a registered ready, so the output never
  // sees a take that depends on its own valid in the same cycle.
  logic sk_push;
  logic sk_pop;
  logic sk_ready;
  logic sk_empty;
  logic sk_valid;
  logic [WORD_W-1:0] sk_data;
  logic sk_eop;
  logic sk_bad;
  logic [CRC32_W-1:0] sk_crc;
  logic [SKID_CW-1:0] sk_count;
  logic [SKID_CW-1:0] sk_count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sk_full;  // the registered ready keeps pushes off a full skid
  /* verilator lint_on UNUSEDSIGNAL */

  assign sk_push  = pkt.valid && sk_ready;
  assign sk_valid = !sk_empty;

  pc_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (!srst),
      .clear    (1'b0),
      .push     (sk_push),
      .push_data({pkt.data, pkt.eop, pkt.bad, pkt.crc}),
      .full     (sk_full),
      .pop      (sk_pop),
      .pop_data ({sk_data, sk_eop, sk_bad, sk_crc}),
      .empty    (sk_empty),
      .count    (sk_count)
  );

  assign sk_count_next = sk_count + SKID_CW'(sk_push) - SKID_CW'(sk_pop);

  // The header flag and cells of the head are kept in flops of their own beside the skid,
  // because the skid's read pointer selects every bit of the word and reaches them late.
  logic head_sop;
  pkt_cells_t head_cells;
  logic behind_sop;  // the word behind the head
  pkt_cells_t behind_cells;

  always_ff @(posedge clk) begin
    if (sk_pop && sk_count == SKID_CW'(2)) begin
      head_sop   <= behind_sop;
      head_cells <= behind_cells;
    end else if (sk_push && (sk_count == '0 || (sk_pop && sk_count == SKID_CW'(1)))) begin
      head_sop   <= pkt.sop;
      head_cells <= pkt.cells;
    end
    if (sk_push && sk_count_next == SKID_CW'(2)) begin
      behind_sop   <= pkt.sop;
      behind_cells <= pkt.cells;
    end
  end

  always_ff @(posedge clk) begin
    if (srst) sk_ready <= 1'b0;
    else sk_ready <= sk_count_next < SKID_CW'(SKID_DEPTH);
  end

  assign pkt.ready = sk_ready;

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

  // While the link is down the packet in progress keeps filling the replay
  // buffer without being sent, so a resumed link can replay it whole.
  assign in_packet = tx_state inside {TX_HDR, TX_PAY, TX_DRAIN};
  assign take = sk_valid && in_packet && (slot_free || !on_line);
  assign sk_pop = take;
  assign end_go = (tx_state == TX_END) && (slot_free || !on_line);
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
  logic ack_in;
  lseq_t ack_in_seq;
  logic ack_valid_q;
  logic ack_nak_q;
  logic ack_busy_q;
  logic ack_read_q;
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

  // PACKET TABLES
  // Each sent packet leaves its end pointer, for retiring on a cumulative
  // ACK, and its CRC-32, for the END of a replay.
  //
  // The END decision settles late and would reach every row enable of both tables, so the
  // entry is registered and written a cycle after END. An ACK lookup of the slot in that
  // cycle takes the registered pointer instead of the table.
  logic table_write;
  logic [SLOT_W-1:0] table_slot;
  logic [PTR_W-1:0] table_end_ptr;
  logic [CRC32_W-1:0] table_crc;
  logic ack_lookup;
  logic ack_meets_end;
  logic ack_meets_write;
  logic [SLOT_W-1:0] ack_slot;
  logic [PTR_W-1:0] end_ptr_read;
  logic crc_lookup;
  lseq_t rp_seq;
  logic [CRC16_W-1:0] rp_seq_check;  // check share of rp_seq in a START body
  logic [CRC32_W-1:0] rp_crc;
  logic send_start;

  always_ff @(posedge clk) begin
    if (srst) table_write <= 1'b0;
    else table_write <= end_good;
  end

  // Loaded in every END cycle, sent or not, so that END itself only reaches the write enable
  always_ff @(posedge clk) begin
    if (tx_state == TX_END) begin
      table_slot <= next_seq[SLOT_W-1:0];
      table_end_ptr <= wr_ptr;
      table_crc <= pkt_crc;
    end
  end

  pc_ram_2p #(
      .DEPTH(SLOTS),
      .WIDTH(PTR_W)
  ) u_end_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(table_slot),
      .wr_data(table_end_ptr),
      .rd_en  (ack_lookup),
      .rd_addr(ack_slot),
      .rd_data(end_ptr_read)
  );

  pc_ram_2p #(
      .DEPTH(SLOTS),
      .WIDTH(CRC32_W)
  ) u_crc_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(table_slot),
      .wr_data(table_crc),
      .rd_en  (crc_lookup),
      .rd_addr(rp_seq[SLOT_W-1:0]),
      .rd_data(rp_crc)
  );

  // RECEIVED ACK AND NAK
  // The table is read in the cycle the word arrives and the pointers move in
  // the next one. A lookup that meets the END of a packet on its slot cannot
  // belong to a valid ACK and is skipped.
  logic unacked;  // next_seq differs from acked_seq
  logic ack_in_range;  // ack_seq_q lies between acked_seq and next_seq
  logic ack_at_base;  // ack_seq_q equals acked_seq
  logic ack_at_next;  // ack_seq_q equals next_seq
  logic ack_in_window;
  logic nak_apply;
  logic progress;
  logic ack_bypass_q;
  logic [PTR_W-1:0] bypass_ptr_q;
  lseq_t acked_kept;  // acked_seq_next unless the sequences restart
  lseq_t ack_offset;
  lseq_t ack_window;

  assign ack_in = ctl.cw_valid && (ctl.cw_type inside {CW_ACK, CW_NAK});
  assign ack_in_seq = ctl.cw_body[BODY_SEQ_LSB+:LSEQ_W];
  assign ack_slot = SLOT_W'(ack_in_seq - LSEQ_W'(1));
  assign ack_meets_end = end_good && next_seq[SLOT_W-1:0] == ack_slot;
  assign ack_meets_write = table_write && table_slot == ack_slot;
  assign ack_lookup = ack_in && !ack_meets_end && !ack_meets_write;

  always_ff @(posedge clk) begin
    if (srst || link.seq_restart) ack_valid_q <= 1'b0;
    else ack_valid_q <= ack_in;
  end

  always_ff @(posedge clk) begin
    ack_nak_q <= (ctl.cw_type == CW_NAK);
    ack_busy_q <= ctl.cw_body[BODY_BUSY_BIT];
    ack_read_q <= ack_in && !ack_meets_end;
    ack_seq_q <= ack_in_seq;
    ack_bypass_q <= ack_meets_write;
    bypass_ptr_q <= table_end_ptr;
  end

  // The sequence compares are made a cycle ahead on the next values of the three sequences,
  // so the replay decision and the START behind it begin at flops. Both outcomes of END are
  // compared, and END and the restart only select.
  assign acked_kept = ack_apply ? ack_seq_q : acked_seq;
  assign ack_offset = ack_in_seq - acked_kept;
  assign ack_window = next_seq - acked_kept;

  always_ff @(posedge clk) begin
    if (srst || link.seq_restart) begin
      unacked <= 1'b0;
      ack_in_range <= ack_in_seq == '0;
      ack_at_base <= ack_in_seq == '0;
      ack_at_next <= ack_in_seq == '0;
    end else begin
      unacked <= end_good ? ack_window != '1 : ack_window != '0;
      ack_in_range <= end_good ? ack_offset <= ack_window + LSEQ_W'(1) : ack_offset <= ack_window;
      ack_at_base <= ack_in_seq == acked_kept;
      ack_at_next <= end_good ? ack_in_seq == next_seq + LSEQ_W'(1) : ack_in_seq == next_seq;
    end
  end

  assign ack_in_window = ack_valid_q && ack_in_range;
  assign progress = ack_in_window && !ack_at_base && ack_read_q;
  assign ack_apply = progress;
  assign ack_ptr = ack_bypass_q ? bypass_ptr_q : end_ptr_read;
  assign nak_apply = ack_in_window && ack_nak_q && (ack_at_base || ack_read_q);

  // REPLAY
  logic ack_timeout;
  logic rp_start;
  logic rp_send_start;
  logic rp_send_end;
  logic retrain_req;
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

  // CHARGE WHILE SHORT OF CREDITS
  // The cells of the next new packet are not visible here, so a wait is assumed whenever the
  // room is below the largest packet. CHARGE is harmless then, because it never moves the
  // receiver's count past what it will see in the next START.
  logic [TIMER_W-1:0] charge_timer;
  logic [TIMER_W-1:0] charge_timer_step;
  logic credit_wait;
  logic credit_wait_live;  // credit_wait on a live link
  logic charge_tick;  // registered compare of the timer with the refresh period
  logic charge_due;
  logic send_charge;

  assign credit_wait = on_line && credit_wait_live;
  assign credit_wait_live = (tx_state == TX_IDLE) && !rb_broken &&
      ((rp_waiting && cred_t'(rp_cells) > link.tx_room) ||
       (!rp_busy_live && link.tx_room < CRED_W'(MAX_PKT_CELLS)));
  assign charge_timer_step = charge_timer + TIMER_W'(1);
  assign charge_due = rp_slot && start_open && (tx_state == TX_IDLE) &&
      (rp_charging || (charge_tick && credit_wait));
  assign send_charge = charge_due && !send_start;

  always_ff @(posedge clk) begin
    if (srst || !credit_wait || send_charge) begin
      charge_timer <= '0;
      charge_tick  <= 1'b0;
    end else if (!charge_tick) begin
      charge_timer <= charge_timer_step;
      charge_tick  <= cfg.refresh_cycles != '0 && charge_timer_step >= cfg.refresh_cycles;
    end else begin
      charge_tick <= cfg.refresh_cycles != '0 && charge_timer >= cfg.refresh_cycles;
    end
  end

  // OUTPUT WORD
  // Every candidate word is formed whole with its check field, so that the decisions, which
  // settle late in the cycle, only select. The check field of a word is linear in its bits,
  // and the shares of the sequence numbers are registered with them.
  localparam logic [WORD_W-1:0] IDLE_WORD = {
    crc16_ctrl({CW_IDLE, CW_BODY_W'(0)}), CW_IDLE, CW_BODY_W'(0)
  };

  function automatic logic [WORD_W-1:0] control_word(input cw_type_e kind,
                                                     input logic [CW_BODY_W-1:0] body);
    return {check_field({kind, body}), kind, body};
  endfunction

  logic packet_data;
  logic [WORD_W-1:0] packet_word;
  logic [CW_BODY_W-1:0] nak_body;
  logic [CW_BODY_W-1:0] ack_body;
  logic [CW_BODY_W-1:0] end_body;
  logic [CW_BODY_W-1:0] replay_end_body;
  logic [WORD_W-1:0] nak_word;
  logic [WORD_W-1:0] ack_word;
  logic [WORD_W-1:0] fc_word;
  logic [WORD_W-1:0] end_word;
  logic [WORD_W-1:0] replay_end_word;
  logic [CRC16_W-1:0] charge_check;
  logic [CW_BODY_W-1:0] charge_body;
  logic [WORD_W-1:0] start_word;
  logic [WORD_W-1:0] replay_start_word;
  logic [WORD_W-1:0] charge_word;
  logic free_start;
  logic free_replay_start;
  logic free_charge;
  logic free_credit;  // one of the three goes
  logic [WORD_W-1:0] credit_word;
  logic free_ctrl;
  logic [WORD_W-1:0] free_word;
  pkt_cells_t start_cells;

  assign send_start  = start_new || rp_send_start;
  assign start_cells = rp_send_start ? rp_cells : head_cells;

  // CONTROL WORD BODIES
  always_comb begin
    nak_body = '0;
    nak_body[BODY_SEQ_LSB+:LSEQ_W] = ctl.ack_seq;
    nak_body[BODY_BUSY_BIT] = ctl.nak_busy;

    ack_body = '0;
    ack_body[BODY_SEQ_LSB+:LSEQ_W] = ctl.ack_seq;
    if (cw_head_valid && cw_head_type == CW_CREDIT) begin
      ack_body[BODY_CRVALID_BIT] = 1'b1;
      ack_body[BODY_CREDIT_LSB+:CRED_W] = cw_head_body[BODY_CREDIT_LSB+:CRED_W];
    end

    end_body = '0;
    end_body[BODY_SEQ_LSB+:LSEQ_W] = next_seq;
    if (!pkt_bad) end_body[BODY_CRC32_LSB+:CRC32_W] = pkt_crc;

    replay_end_body = '0;
    replay_end_body[BODY_SEQ_LSB+:LSEQ_W] = rp_seq;
    replay_end_body[BODY_CRC32_LSB+:CRC32_W] = rp_crc;
  end

  assign nak_word = control_word(CW_NAK, nak_body);
  assign ack_word = control_word(CW_ACK, ack_body);
  assign fc_word = control_word(cw_head_type, cw_head_body);
  assign end_word = control_word(pkt_bad ? CW_END_NULL : CW_END, end_body);
  assign replay_end_word = control_word(CW_END, replay_end_body);

  // PACKET WORD OF A FREE SLOT
  // In a slot that no control word takes, on a live link, the packet word follows from flops
  // alone, so it is chosen before the control words are known.
  always_comb begin
    packet_data = 1'b0;
    packet_word = IDLE_WORD;

    if (sk_valid && tx_state inside {TX_HDR, TX_PAY}) begin
      packet_data = 1'b1;
      packet_word = sk_data;
    end else if (tx_state == TX_END) begin
      packet_word = end_word;
    end else if (rb_pop_ready) begin
      packet_data = 1'b1;
      packet_word = rb_head_data;
    end else if (rp_end_ready) begin
      packet_word = replay_end_word;
    end
  end

  always_comb begin
    charge_body = '0;
    charge_body[BODY_CHARGE_LSB+:CRED_W] = link.tx_charge;
  end

  assign charge_check = crc16_data_part({CW_TYPE_W'(0), charge_body});

  always_comb begin
    start_word = {START_CHECK ^ charge_check ^ next_seq_check, CW_START, charge_body};
    start_word[BODY_SEQ_LSB+:LSEQ_W] = next_seq;
    replay_start_word = {START_CHECK ^ charge_check ^ rp_seq_check, CW_START, charge_body};
    replay_start_word[BODY_SEQ_LSB+:LSEQ_W] = rp_seq;
    charge_word = {CHARGE_CHECK ^ charge_check, CW_CHARGE, charge_body};
  end

  // FREE SLOT
  // START, CHARGE and the packet word as they are decided for a slot that no control word
  // takes on a live link. All three decisions need such a slot, so the word of the slot is
  // formed before NAK, ACK and the link state are known, and these select last.
  assign free_start = (tx_state == TX_IDLE) && !link.seq_restart && !rp_busy_live && !rb_broken &&
      sk_valid && head_sop && !link.charge_valid && (cred_t'(head_cells) <= link.tx_room);
  assign free_replay_start = rp_start_ready && !link.seq_restart;
  assign free_charge = !link.seq_restart && (tx_state == TX_IDLE) &&
      (rp_charging || (charge_tick && credit_wait_live));

  // The three credit words share their charge field, so only their sequence, type and check
  // bits wait on which of them goes.
  assign free_credit = free_start || free_replay_start || free_charge;

  always_comb begin
    if (free_start) credit_word = start_word;
    else if (free_replay_start) credit_word = replay_start_word;
    else credit_word = charge_word;
  end

  assign free_ctrl = free_credit || !packet_data;
  assign free_word = free_credit ? credit_word : packet_word;

  // OUTPUT REGISTER
  // Below NAK and ACK a flow-control word goes whenever one waits
  always_ff @(posedge clk) begin
    if (srst) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= IDLE_WORD;
    end else if (send_nak) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= nak_word;
    end else if (send_ack) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= ack_word;
    end else if (cw_head_valid) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= fc_word;
    end else if (!on_line) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= IDLE_WORD;
    end else begin
      tx_ctrl_o <= free_ctrl;
      tx_data_o <= free_word;
    end
  end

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
  // Both rooms are registered and leave out everything this unit holds or may spend that the
  // credit room and the replay pointers do not show yet: the header in the skid, a replayed
  // header waiting for its START and the charge on its way to flow control. They are formed
  // from flops, and a header arriving from the output only selects. Credits and ACKs may lag.
  //
  // The cells of a new packet are counted from its arrival until flow control has its charge.
  // The count gives them back on the registered charge rather than at START, and the held
  // words give back a header on a registered copy of its take, so that neither count waits
  // on the decisions of the cycle.
  logic [OWN_W-1:0] queued_cells;  // arrived headers whose charge the room does not show
  logic [OWN_W-1:0] own_cells;
  logic [PTR_W-1:0] held_words;  // still counts the header taken in the last cycle
  logic [PTR_W-1:0] taken_words;  // words of that header
  logic [PTR_W-1:0] own_words;
  logic [PTR_W-1:0] head_words;
  logic arrive_sop;
  logic [PTR_W-1:0] arrive_words;
  logic charge_replay;  // the charge on its way belongs to a replayed START
  logic charge_new;
  logic [OWN_W:0] low_cells;  // low bits of the room less the own cells, sign on top
  logic [OWN_W:0] low_cells_arrive;
  logic [CRED_W-OWN_W-1:0] high_room;
  logic [CRED_W-OWN_W-1:0] high_room_less;
  logic high_room_zero;
  logic [PTR_W:0] spare_words;
  logic [PTR_W:0] spare_words_arrive;

  assign arrive_sop   = sk_push && pkt.sop;
  assign arrive_words = PTR_W'(pkt.data[ROUTE_W+:PLEN_W]) + PTR_W'(1);
  assign head_words   = PTR_W'(in_len) + PTR_W'(1);
  assign charge_new   = link.charge_valid && !charge_replay;

  always_ff @(posedge clk) begin
    if (srst) charge_replay <= 1'b0;
    else charge_replay <= rp_send_start;
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      queued_cells <= '0;
      held_words   <= '0;
      taken_words  <= '0;
    end else begin
      queued_cells <= queued_cells + (arrive_sop ? OWN_W'(pkt.cells) : '0) -
          (charge_new ? OWN_W'(link.charge_cells) : '0);
      held_words <= held_words + (arrive_sop ? arrive_words : '0) - taken_words;
      taken_words <= (take && head_sop) ? head_words : '0;
    end
  end

  assign own_cells = queued_cells + (charge_replay ? OWN_W'(link.charge_cells) : '0) +
      (rp_waiting ? OWN_W'(rp_cells) : '0);
  assign own_words = (resv_ptr - retire_ptr) + held_words - taken_words;

  // The own cells stay below 2 ** OWN_W, so only the low bits of the credit room are
  // subtracted, and the high bits take the borrow from a decrement formed beside it.
  assign high_room = link.tx_room[CRED_W-1:OWN_W];
  assign high_room_less = high_room - (CRED_W - OWN_W)'(1);
  assign high_room_zero = high_room == '0;
  assign low_cells = {1'b0, link.tx_room[OWN_W-1:0]} - {1'b0, own_cells};
  assign low_cells_arrive = {1'b0, link.tx_room[OWN_W-1:0]} - {1'b0, own_cells} -
      (OWN_W + 1)'(pkt.cells);

  function automatic cred_t room_of(input logic [OWN_W:0] low);
    if (!low[OWN_W]) return {high_room, low[OWN_W-1:0]};
    if (high_room_zero) return '0;
    return {high_room_less, low[OWN_W-1:0]};
  endfunction

  // The word room is one subtraction of every term, and its sign bit clamps it at zero
  assign spare_words = (PTR_W + 1)'(REPLAY_WORDS) - {1'b0, own_words};
  assign spare_words_arrive = (PTR_W + 1)'(REPLAY_WORDS) - {1'b0, own_words} - {1'b0, arrive_words};

  always_ff @(posedge clk) begin
    if (srst) begin
      pkt.room_cells <= '0;
      pkt.room_words <= '0;
    end else begin
      if (arrive_sop) begin
        pkt.room_cells <= room_of(low_cells_arrive);
        pkt.room_words <= spare_words_arrive[PTR_W] ? '0 : spare_words_arrive[PTR_W-1:0];
      end else begin
        pkt.room_cells <= room_of(low_cells);
        pkt.room_words <= spare_words[PTR_W] ? '0 : spare_words[PTR_W-1:0];
      end
    end
  end

  // STATISTICS AND ERRORS
  always_ff @(posedge clk) begin
    if (srst) begin
      stat.tx_pkt <= 1'b0;
      stat.tx_replay <= 1'b0;
      err.ev.valid <= 1'b0;
    end else begin
      stat.tx_pkt <= (end_go && on_line) || rp_send_end;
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
