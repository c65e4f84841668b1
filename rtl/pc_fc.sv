// Link bring-up, credits and flow-control words of one port.
module pc_fc
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic phy_link_up_i,
    output logic phy_retrain_o,
    pc_cfg_if.unit cfg,
    pc_fclink_if.fc link,
    pc_linkctl_if.fc ctl,
    pc_bufstat_if.fc bufstat,
    pc_err_if.src err
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int INIT_RESEND_CYCLES = 64;
  localparam int INIT_TIMER_W = $clog2(INIT_RESEND_CYCLES);
  localparam int GAP_W = $clog2(CTRL_MIN_GAP + 1);
  localparam int REFRESH_W = 16;
  localparam int RETRAIN_W = 4;
  localparam int XQ_DEPTH = 4;
  localparam int XQ_W = 1 + $bits(prefix_t);
  localparam int XQ_COUNT_W = $clog2(XQ_DEPTH + 1);
  localparam int PROMISE_LAG = 6;  // header accepted to available count updated, with margin

  // ERR_CREDIT syndromes
  localparam logic [ERR_SYND_W-1:0] SYND_LIMIT_BACK = 8'd1;
  localparam logic [ERR_SYND_W-1:0] SYND_OVERSPEND = 8'd2;
  localparam logic [ERR_SYND_W-1:0] SYND_OVERRUN = 8'd3;
  localparam logic [ERR_SYND_W-1:0] SYND_START_BACK = 8'd4;

  typedef enum logic [1:0] {
    LINK_DOWN,
    LINK_INIT,
    LINK_UP,
    LINK_RETRAIN
  } link_state_e;

  logic srst;

  assign srst = !rst_n_q || cfg.port_rst[PORT];

  // PHY STATE
  // The PHY's link state is registered before any use, so a bring-up or a drop reaches the
  // link state a cycle later.
  logic phy_up;

  always_ff @(posedge clk) begin
    if (srst) phy_up <= 1'b0;
    else phy_up <= phy_link_up_i;
  end

  assign link.phy_up = phy_up;

  // True when a is ahead of b on the wrapping counter circle.
  function automatic logic ahead(input cred_t a, input cred_t b);
    cred_t diff;
    diff = a - b;
    return (diff != '0) && !diff[CRED_W-1];
  endfunction

  // RECEIVED CONTROL WORDS
  logic  rx_init;
  logic  rx_init_request;
  logic  rx_init_reply;
  logic  rx_init_resume;
  logic  rx_other;
  logic  rx_credit;
  cred_t rx_credit_value;
  logic  rx_charge;
  cred_t rx_charge_value;
  logic  rx_ack;
  lseq_t rx_ack_seq;

  assign rx_init = ctl.cw_valid && ctl.cw_type == CW_INIT;
  assign rx_init_request = rx_init && !ctl.cw_body[BODY_REPLY_BIT];
  assign rx_init_reply = rx_init && ctl.cw_body[BODY_REPLY_BIT];
  assign rx_init_resume = ctl.cw_body[BODY_RESUME_BIT];
  assign rx_other = ctl.cw_valid && ctl.cw_type != CW_INIT;
  assign rx_credit = ctl.cw_valid &&
      (ctl.cw_type == CW_CREDIT || (ctl.cw_type == CW_ACK && ctl.cw_body[BODY_CRVALID_BIT]));
  assign rx_credit_value = ctl.cw_body[BODY_CREDIT_LSB+:CRED_W];
  assign rx_charge = ctl.cw_valid && ctl.cw_type == CW_CHARGE;
  assign rx_charge_value = ctl.cw_body[BODY_CHARGE_LSB+:CRED_W];
  assign rx_ack = ctl.cw_valid && (ctl.cw_type == CW_ACK || ctl.cw_type == CW_NAK);
  assign rx_ack_seq = ctl.cw_body[BODY_SEQ_LSB+:LSEQ_W];

  // LINK STATE
  link_state_e state;
  logic own_resume;  // the link has been up since the last reset
  logic heard;  // an INIT arrived in this bring-up
  logic peer_resume;  // resume flag of the newest INIT heard
  logic reply_sent;  // an INIT with reply 1 went out in this bring-up
  logic init_pending;
  logic [INIT_TIMER_W-1:0] init_timer;

  logic bring_start;
  logic first_heard;
  logic init_acked;
  logic init_resend;
  logic go_up;
  logic up_resume;
  logic up_restart;
  logic peer_restart;
  logic retrain_start;
  logic retrain_fail;
  logic phy_drop;
  logic word_taken;

  // A bring-up begins in the first cycle with the PHY up, and an INIT received in that cycle
  // already counts.
  assign bring_start = state == LINK_DOWN && phy_up;
  assign first_heard = rx_init && (bring_start || (state == LINK_INIT && !heard));
  assign word_taken = link.cw_req && link.cw_ready;
  assign init_acked = word_taken && state == LINK_INIT;
  assign init_resend = init_timer == INIT_TIMER_W'(INIT_RESEND_CYCLES - 2);

  assign go_up = state == LINK_INIT && phy_up && !link.retrain_req && reply_sent &&
      (rx_init_reply || rx_other);
  assign up_resume = own_resume && (rx_init ? rx_init_resume : peer_resume);
  assign up_restart = go_up && !up_resume;
  assign peer_restart = state == LINK_UP && phy_up && !link.retrain_req && rx_init_request;
  assign retrain_start = phy_up && link.retrain_req && (state == LINK_INIT || state == LINK_UP);
  assign phy_drop = state == LINK_UP && !phy_up;

  always_ff @(posedge clk) begin
    if (srst) begin
      state <= LINK_DOWN;
      own_resume <= 1'b0;
      heard <= 1'b0;
      peer_resume <= 1'b0;
      reply_sent <= 1'b0;
      link.seq_restart <= 1'b0;
      link.resume <= 1'b0;
    end else begin
      link.seq_restart <= 1'b0;
      link.resume <= 1'b0;

      if (!phy_up) begin
        state <= LINK_DOWN;
      end else begin
        case (state)
          LINK_DOWN: begin
            state <= LINK_INIT;
            heard <= rx_init;
            peer_resume <= rx_init && rx_init_resume;
            reply_sent <= 1'b0;
          end

          LINK_INIT: begin
            if (retrain_start) begin
              state <= LINK_RETRAIN;
            end else if (go_up) begin
              state <= LINK_UP;
              own_resume <= 1'b1;
              link.seq_restart <= !up_resume;
              link.resume <= up_resume;
            end
            if (rx_init) begin
              heard <= 1'b1;
              peer_resume <= rx_init_resume;
            end
            if (init_acked && heard) reply_sent <= 1'b1;
          end

          // INIT with reply 0 while up means the partner began a new bring-up
          LINK_UP: begin
            if (retrain_start) begin
              state <= LINK_RETRAIN;
            end else if (peer_restart) begin
              state <= LINK_INIT;
              heard <= 1'b1;
              peer_resume <= rx_init_resume;
              reply_sent <= 1'b0;
            end
          end

          LINK_RETRAIN: ;

          default: state <= LINK_DOWN;
        endcase
      end

      // A replay word the transmitter cannot send again forces the next bring-up without resume
      if (link.restart_req) own_resume <= 1'b0;
    end
  end

  assign link.link_up = state == LINK_UP;

  always_ff @(posedge clk) begin
    if (srst) phy_retrain_o <= 1'b0;
    else phy_retrain_o <= phy_up && (retrain_start || state == LINK_RETRAIN);
  end

  assign link.retrain = phy_retrain_o;

  // INIT SCHEDULE
  // The body of a pending INIT is built when it is taken, so an INIT that waits while the
  // first partner INIT arrives already carries reply 1.
  always_ff @(posedge clk) begin
    if (srst) begin
      init_pending <= 1'b0;
      init_timer   <= '0;
    end else if (bring_start || peer_restart) begin
      init_pending <= 1'b1;
      init_timer   <= '0;
    end else if (state == LINK_INIT) begin
      if (init_acked) begin
        init_timer <= '0;
      end else if (init_timer != '1) begin
        init_timer <= init_timer + INIT_TIMER_W'(1);
      end

      if (first_heard || (init_resend && !init_acked)) begin
        init_pending <= 1'b1;
      end else if (init_acked) begin
        init_pending <= 1'b0;
      end
    end else begin
      init_pending <= 1'b0;
    end
  end

  // RETRAIN SERIES
  // U is followed from the ACK and NAK words themselves. A valid one is never more than the
  // replay buffer's packets ahead, so ahead by 1 to 127 is exactly the transmitter's progress.
  lseq_t acked_seq;
  lseq_t ack_step;
  logic progress;
  logic [RETRAIN_W-1:0] retrain_count;

  assign ack_step = rx_ack_seq - acked_seq;
  assign progress = rx_ack && ack_step != '0 && !ack_step[LSEQ_W-1];
  assign retrain_fail = retrain_start && cfg.retrain_limit != '0 &&
      (retrain_count + RETRAIN_W'(1)) >= cfg.retrain_limit;

  always_ff @(posedge clk) begin
    if (srst || up_restart) begin
      acked_seq <= '0;
      retrain_count <= '0;
    end else begin
      if (progress) acked_seq <= rx_ack_seq;

      if (progress || retrain_fail) begin
        retrain_count <= '0;
      end else if (retrain_start && retrain_count != '1) begin
        retrain_count <= retrain_count + RETRAIN_W'(1);
      end
    end
  end

  // TRANSMIT CREDITS
  // A received limit is registered first and applied in the next cycle. The word that brings
  // the link up is staged like any other and lands after the counters restart. The room is a
  // register, and it shows a START's charge in the cycle after the transmitter reports it.
  // A limit received while up is applied even when the link has left the up state in the
  // staging cycle, because a retrain keeps the counters and the limit would be lost.
  logic  credit_staged;
  cred_t credit_value;
  cred_t credit_gap;  // staged limit less the charge before the staging cycle
  logic  credit_restart;  // the counters restarted in the staging cycle
  pkt_cells_t staged_cells;  // charge of the staging cycle
  cred_t tx_limit;
  cred_t tx_charge;
  cred_t tx_gap;  // tx_limit - tx_charge, wrapping
  cred_t tx_room;
  cred_t tx_limit_base;
  cred_t tx_limit_next;
  cred_t tx_charge_next;
  cred_t tx_gap_next;
  cred_t tx_room_next;
  cred_t charge_now;
  logic  credit_take;
  logic  credit_raise;

  always_ff @(posedge clk) begin
    if (srst) credit_staged <= 1'b0;
    else credit_staged <= rx_credit && (state == LINK_UP || go_up);
  end

  // The limit's subtraction is done here, ahead of the charges that follow, so the room
  // subtracts only the charges of the staging and taking cycles, which are a few cells.
  always_ff @(posedge clk) begin
    credit_value <= rx_credit_value;
    credit_gap <= rx_credit_value - tx_charge;
    credit_restart <= up_restart;
    staged_cells <= (link.charge_valid && !up_restart) ? link.charge_cells : '0;
  end

  assign credit_take = credit_staged;
  assign credit_raise = credit_take && ahead(credit_value, tx_limit);
  assign tx_limit_base = up_restart ? '0 : tx_limit;
  assign tx_limit_next = credit_raise ? credit_value : tx_limit_base;
  assign charge_now = link.charge_valid ? CRED_W'(link.charge_cells) : '0;

  always_comb begin
    tx_charge_next = tx_charge;
    if (up_restart) begin
      tx_charge_next = '0;
    end else if (link.charge_valid) begin
      tx_charge_next = tx_charge + CRED_W'(link.charge_cells);
    end
  end

  // NEXT ROOM
  // Both candidate gaps are formed at once with one subtraction each, and the raise of the
  // limit only selects. The credit gap was taken against the charge before the staging cycle,
  // or against zero when the counters restarted then.
  cred_t credit_base;
  cred_t credit_cells;
  cred_t kept_charged;
  cred_t credit_charged;

  function automatic cred_t room_of(input cred_t diff);
    return (diff != '0 && !diff[CRED_W-1]) ? diff : '0;
  endfunction

  assign credit_base = credit_restart ? credit_value : credit_gap;
  assign credit_cells = CRED_W'(staged_cells) + charge_now;
  assign kept_charged = tx_gap - charge_now;
  assign credit_charged = credit_base - credit_cells;

  always_comb begin
    if (up_restart) begin
      tx_gap_next  = '0;
      tx_room_next = '0;
    end else if (credit_raise) begin
      tx_gap_next  = credit_charged;
      tx_room_next = room_of(credit_charged);
    end else begin
      tx_gap_next  = kept_charged;
      tx_room_next = room_of(kept_charged);
    end
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      tx_limit  <= '0;
      tx_charge <= '0;
      tx_gap    <= '0;
      tx_room   <= '0;
    end else begin
      tx_limit  <= tx_limit_next;
      tx_charge <= tx_charge_next;
      tx_gap    <= tx_gap_next;
      tx_room   <= tx_room_next;
    end
  end

  assign link.tx_room   = tx_room;
  assign link.tx_charge = tx_charge;

  // RECEIVE CREDITS
  cred_t rx_count;
  cred_t rx_count_base;
  cred_t adv_limit;
  cred_t sent_limit;
  cred_t start_total;
  cred_t window_limit;
  cred_t avail_limit;
  logic  window_smaller;
  logic  window_ahead;
  logic  avail_ahead;
  cred_t candidate;
  logic  candidate_ahead;
  logic  charge_take;

  assign start_total = ctl.start_charge + CRED_W'(ctl.start_cells);
  assign charge_take = rx_charge && (state == LINK_UP || go_up);
  assign rx_count_base = up_restart ? '0 : rx_count;

  // The limit is the received count plus the smaller of the window and the available cells.
  // Both sums and their compares with the advertised limit are formed at once, so the
  // smaller one only selects.
  assign window_limit = rx_count + CRED_W'(cfg.credit_window);
  assign avail_limit = rx_count + CRED_W'(bufstat.avail_cells);
  assign window_smaller = cell_cnt_t'(cfg.credit_window) < bufstat.avail_cells;
  assign window_ahead = ahead(window_limit, adv_limit);
  assign avail_ahead = ahead(avail_limit, adv_limit);
  assign candidate = window_smaller ? window_limit : avail_limit;
  assign candidate_ahead = window_smaller ? window_ahead : avail_ahead;

  always_ff @(posedge clk) begin
    if (srst) begin
      rx_count  <= '0;
      adv_limit <= '0;
    end else begin
      if (ctl.start_valid && ahead(start_total, rx_count)) begin
        rx_count <= start_total;
      end else if (charge_take && ahead(rx_charge_value, rx_count_base)) begin
        rx_count <= rx_charge_value;
      end else begin
        rx_count <= rx_count_base;
      end

      if (up_restart) begin
        adv_limit <= '0;
      end else if (candidate_ahead) begin
        adv_limit <= candidate;
      end
    end
  end

  // PROMISED CELLS
  // The received count is taken PROMISE_LAG cycles late, so a packet's cells stay promised
  // until the input queues have committed it and taken its cells out of the available count.
  cred_t rx_lag[PROMISE_LAG];
  cred_t promised;

  assign promised = adv_limit - rx_lag[PROMISE_LAG-1];

  always_ff @(posedge clk) begin
    if (srst || up_restart) begin
      rx_lag <= '{default: '0};
      bufstat.promised_cells <= '0;
    end else begin
      rx_lag[0] <= rx_count;
      for (int i = 1; i < PROMISE_LAG; i++) rx_lag[i] <= rx_lag[i-1];

      if (!ahead(adv_limit, rx_lag[PROMISE_LAG-1])) begin
        bufstat.promised_cells <= '0;
      end else if (promised[CRED_W-1:CELL_CNT_W] != '0) begin
        bufstat.promised_cells <= '1;
      end else begin
        bufstat.promised_cells <= promised[CELL_CNT_W-1:0];
      end
    end
  end

  // CREDIT SCHEDULE
  logic [GAP_W-1:0] gap_count;
  logic [REFRESH_W-1:0] refresh_timer;
  logic [REFRESH_W-1:0] refresh_period;
  logic credit_force;
  logic refresh_due;
  logic credit_due;
  logic gap_open;
  logic word_acked;
  logic credit_acked;

  assign word_acked = word_taken && state == LINK_UP;
  assign refresh_period = (cfg.refresh_cycles < REFRESH_W'(CTRL_MIN_GAP)) ?
      REFRESH_W'(CTRL_MIN_GAP) : cfg.refresh_cycles;
  assign refresh_due = cfg.refresh_cycles != '0 && refresh_timer >= refresh_period;
  assign gap_open = gap_count >= GAP_W'(CTRL_MIN_GAP - 1) && !credit_acked;
  assign credit_due = credit_force || refresh_due || adv_limit != sent_limit;

  always_ff @(posedge clk) begin
    if (srst) begin
      gap_count <= GAP_W'(CTRL_MIN_GAP);
      refresh_timer <= '0;
      credit_force <= 1'b0;
      sent_limit <= '0;
    end else begin
      if (credit_acked) begin
        gap_count <= '0;
      end else if (gap_count != GAP_W'(CTRL_MIN_GAP)) begin
        gap_count <= gap_count + GAP_W'(1);
      end

      if (credit_acked) begin
        refresh_timer <= '0;
      end else if (refresh_timer != '1) begin
        refresh_timer <= refresh_timer + REFRESH_W'(1);
      end

      if (go_up) begin
        credit_force <= 1'b1;
      end else if (credit_acked) begin
        credit_force <= 1'b0;
      end

      if (up_restart) begin
        sent_limit <= '0;
      end else if (credit_acked) begin
        sent_limit <= adv_limit;
      end
    end
  end

  // XOFF AND XON QUEUE
  // Requests are kept while the link is down and go out once it is up again. The input queues
  // hold a request until it is taken, so the take is decided from flops on the request of the
  // cycle before, and the word taken is the one shown in the cycle of the acknowledge. No path
  // then runs from xoff_req to xoff_ack, at the cost of one take every second cycle.
  logic xoff_ack;
  logic xoff_take;
  logic xq_full;
  logic xq_empty;
  logic [XQ_W-1:0] xq_head;
  logic xq_xon;
  prefix_t xq_prefix;
  logic xq_push;
  logic xq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XQ_COUNT_W-1:0] xq_count;  // full and empty are enough
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (srst) xoff_ack <= 1'b0;
    else xoff_ack <= bufstat.xoff_req && !xoff_ack && !xq_full;
  end

  assign bufstat.xoff_ack = xoff_ack;
  assign xoff_take = xoff_ack && bufstat.xoff_req;
  assign {xq_xon, xq_prefix} = xq_head;

  pc_fifo #(
      .WIDTH(XQ_W),
      .DEPTH(XQ_DEPTH)
  ) u_xoff_queue (
      .clk      (clk),
      .rst_n    (rst_n_q),
      .clear    (cfg.port_rst[PORT]),
      .push     (xq_push),
      .push_data({bufstat.xoff_xon, bufstat.xoff_prefix}),
      .full     (xq_full),
      .pop      (xq_pop),
      .pop_data (xq_head),
      .empty    (xq_empty),
      .count    (xq_count)
  );

  // WORD TO SEND WHILE UP
  // XOFF and XON go ahead of CREDIT, and a request taken into an empty queue is loaded at once.
  // A loaded word waits over a link drop instead of being withdrawn. A word the transmitter has
  // taken can still be lost with the link, like a word on the line, and the Xoff refresh sends
  // it again. A CREDIT takes the limit of the cycle it is taken.
  logic word_valid;
  cw_type_e word_type;
  prefix_t word_prefix;
  logic load_ready;
  logic load_open;
  logic load_xoff;
  logic load_direct;
  logic load_credit;

  assign credit_acked = word_acked && word_type == CW_CREDIT;
  assign load_ready = !word_valid || word_acked;
  assign load_open = state == LINK_UP && phy_up && !link.retrain_req && !peer_restart;
  assign load_xoff = load_open && (!xq_empty || xoff_take);
  assign load_direct = load_ready && load_open && xq_empty && xoff_take;
  assign load_credit = load_open && !load_xoff && credit_due && gap_open;
  assign xq_pop = load_ready && load_open && !xq_empty;
  assign xq_push = xoff_take && !load_direct;

  always_ff @(posedge clk) begin
    if (srst) begin
      word_valid <= 1'b0;
      word_type  <= CW_IDLE;
    end else if (load_ready) begin
      word_valid <= load_xoff || load_credit;
      if (xq_pop) begin
        word_type <= xq_xon ? CW_XON : CW_XOFF;
      end else if (load_direct) begin
        word_type <= bufstat.xoff_xon ? CW_XON : CW_XOFF;
      end else begin
        word_type <= CW_CREDIT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xq_pop) word_prefix <= xq_prefix;
    else if (load_direct) word_prefix <= bufstat.xoff_prefix;
  end

  // CONTROL WORD REQUEST
  always_comb begin
    link.cw_req  = 1'b0;
    link.cw_type = word_type;
    link.cw_body = '0;
    if (state == LINK_INIT) begin
      link.cw_req = phy_up && init_pending;
      link.cw_type = CW_INIT;
      link.cw_body[BODY_RESUME_BIT] = own_resume;
      link.cw_body[BODY_REPLY_BIT] = heard;
    end else if (state == LINK_UP) begin
      link.cw_req = phy_up && word_valid;
      if (word_type == CW_CREDIT) begin
        link.cw_body[BODY_CREDIT_LSB+:CRED_W] = adv_limit;
      end else begin
        link.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] = word_prefix.len;
        link.cw_body[BODY_PREFIX_LSB+:ROUTE_W] = word_prefix.prefix;
      end
    end
  end

  // ERRORS
  err_event_t next_err;

  always_comb begin
    next_err = '0;
    next_err.unit = UNIT_FC;
    if (retrain_fail) begin
      next_err.valid = 1'b1;
      next_err.code  = ERR_RETRAIN_FAIL;
      next_err.addr  = ERR_ADDR_W'(cfg.retrain_limit);
    end else if (credit_take && ahead(tx_limit_base, credit_value)) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_CREDIT;
      next_err.addr = credit_value;
      next_err.syndrome = SYND_LIMIT_BACK;
    end else if (link.charge_valid && CRED_W'(link.charge_cells) > link.tx_room) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_CREDIT;
      next_err.addr = tx_charge;
      next_err.syndrome = SYND_OVERSPEND;
    end else if (ctl.start_valid && ahead(start_total, adv_limit)) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_CREDIT;
      next_err.addr = start_total;
      next_err.syndrome = SYND_OVERRUN;
    end else if (ctl.start_valid && ahead(rx_count, ctl.start_charge)) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_CREDIT;
      next_err.addr = ctl.start_charge;
      next_err.syndrome = SYND_START_BACK;
    end else if (retrain_start || phy_drop) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_RETRAIN;
      next_err.addr = ERR_ADDR_W'(retrain_count);
      next_err.syndrome = ERR_SYND_W'(retrain_start);
    end
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      err.ev <= '0;
    end else begin
      err.ev <= next_err;
    end
  end

endmodule
