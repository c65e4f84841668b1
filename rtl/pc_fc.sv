// Link initialization, credits and flow-control words of one port.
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

  localparam int INIT_RETRY_CYCLES = 128;
  localparam int INIT_TIMER_W = $clog2(INIT_RETRY_CYCLES);
  localparam int STABLE_CYCLES = 4096;  // up this long ends a series of retrains
  localparam int STABLE_W = $clog2(STABLE_CYCLES);
  localparam int GAP_W = $clog2(CTRL_MIN_GAP + 1);
  localparam int REFRESH_W = 16;
  localparam int RETRAIN_W = 4;
  localparam int XQ_DEPTH = 4;
  localparam int XQ_W = 1 + $bits(prefix_t);
  localparam int XQ_COUNT_W = $clog2(XQ_DEPTH + 1);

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

  assign srst = !rst_n || cfg.port_rst[PORT];

  // True when a is ahead of b on the wrapping counter circle.
  function automatic logic ahead(input cred_t a, input cred_t b);
    cred_t diff;
    diff = a - b;
    return (diff != '0) && !diff[CRED_W-1];
  endfunction

  // RECEIVED CONTROL WORDS
  logic  rx_init;
  logic  rx_init_request;
  logic  rx_init_answer;
  logic  rx_init_resume;
  logic  rx_credit;
  cred_t rx_credit_value;
  logic  rx_charge;
  cred_t rx_charge_value;

  assign rx_init = ctl.cw_valid && ctl.cw_type == CW_INIT;
  assign rx_init_request = rx_init && !ctl.cw_body[BODY_REPLY_BIT];
  assign rx_init_answer = rx_init && ctl.cw_body[BODY_REPLY_BIT];
  assign rx_init_resume = ctl.cw_body[BODY_RESUME_BIT];
  assign rx_credit = ctl.cw_valid &&
      (ctl.cw_type == CW_CREDIT || (ctl.cw_type == CW_ACK && ctl.cw_body[BODY_CRVALID_BIT]));
  assign rx_credit_value = ctl.cw_body[BODY_CREDIT_LSB+:CRED_W];
  assign rx_charge = ctl.cw_valid && ctl.cw_type == CW_CHARGE;
  assign rx_charge_value = ctl.cw_body[BODY_CHARGE_LSB+:CRED_W];

  // LINK STATE
  link_state_e state;
  logic own_resume;  // the link has been up since the last reset
  logic peer_seen;
  logic peer_resume;
  logic answered;
  logic init_pending;
  logic reply_pending;
  logic [INIT_TIMER_W-1:0] init_timer;
  logic [RETRAIN_W-1:0] retrain_count;
  logic [STABLE_W-1:0] stable_timer;

  logic epoch_start;
  logic go_up;
  logic up_resume;
  logic retrain_start;
  logic retrain_fail;
  logic phy_drop;
  logic load_ready;
  logic load_init;
  logic load_reply;
  logic load_xoff;
  logic load_credit;

  // An INIT without resume on either side starts a new epoch. Every counter restarts, and
  // credit words are taken again only after the partner's INIT of that epoch.
  always_comb begin
    epoch_start = 1'b0;
    if (state == LINK_INIT) epoch_start = rx_init && !(own_resume && rx_init_resume);
    if (state == LINK_UP) epoch_start = rx_init_request && !rx_init_resume;
  end

  assign go_up = state == LINK_INIT && answered && peer_seen && phy_link_up_i && !link.retrain_req;
  assign up_resume = own_resume && peer_resume && !epoch_start;
  assign retrain_start = phy_link_up_i && link.retrain_req &&
      (state == LINK_INIT || state == LINK_UP);
  assign retrain_fail = retrain_start && cfg.retrain_limit != '0 &&
      (retrain_count + RETRAIN_W'(1)) >= cfg.retrain_limit;
  assign phy_drop = state == LINK_UP && !phy_link_up_i;

  always_ff @(posedge clk) begin
    if (srst) begin
      state <= LINK_DOWN;
      own_resume <= 1'b0;
      peer_seen <= 1'b0;
      peer_resume <= 1'b0;
      answered <= 1'b0;
      init_pending <= 1'b0;
      reply_pending <= 1'b0;
      init_timer <= '0;
      link.seq_restart <= 1'b0;
      link.resume <= 1'b0;
    end else begin
      link.seq_restart <= 1'b0;
      link.resume <= 1'b0;

      if (!phy_link_up_i) begin
        state <= LINK_DOWN;
      end else begin
        case (state)
          LINK_DOWN: begin
            state <= LINK_INIT;
            peer_seen <= 1'b0;
            peer_resume <= 1'b1;
            answered <= 1'b0;
            init_pending <= 1'b1;
            reply_pending <= 1'b0;
            init_timer <= '0;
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

            // one INIT without resume from the partner decides the whole exchange
            if (rx_init) begin
              peer_seen   <= 1'b1;
              peer_resume <= peer_resume && rx_init_resume;
            end
            if (rx_init_answer) answered <= 1'b1;

            // resend the own INIT until it is answered
            if (load_ready && load_init) begin
              init_pending <= 1'b0;
              init_timer   <= '0;
            end else if (!init_pending && !answered) begin
              init_timer <= init_timer + INIT_TIMER_W'(1);
              if (init_timer == INIT_TIMER_W'(INIT_RETRY_CYCLES - 1)) init_pending <= 1'b1;
            end
          end

          // An INIT request while up means the partner went through INIT again. With
          // resume the link drops for one cycle and comes back with resume at once, without
          // an own INIT, because a second INIT could make the partner restart in turn.
          LINK_UP: begin
            if (retrain_start) begin
              state <= LINK_RETRAIN;
            end else if (rx_init_request) begin
              state <= LINK_INIT;
              peer_seen <= 1'b1;
              peer_resume <= rx_init_resume;
              answered <= rx_init_resume;
              init_pending <= !rx_init_resume;
              init_timer <= '0;
            end
          end

          LINK_RETRAIN: ;

          default: state <= LINK_DOWN;
        endcase
      end

      // answer every INIT request, the newest one wins over a reply being loaded
      if (rx_init_request && (state == LINK_INIT || state == LINK_UP)) begin
        reply_pending <= 1'b1;
      end else if (load_ready && load_reply) begin
        reply_pending <= 1'b0;
      end
    end
  end

  assign link.link_up  = state == LINK_UP;
  assign phy_retrain_o = state == LINK_RETRAIN;

  // RETRAIN SERIES
  always_ff @(posedge clk) begin
    if (srst) begin
      retrain_count <= '0;
      stable_timer  <= '0;
    end else begin
      if (state != LINK_UP) begin
        stable_timer <= '0;
      end else if (stable_timer != STABLE_W'(STABLE_CYCLES - 1)) begin
        stable_timer <= stable_timer + STABLE_W'(1);
      end

      if (retrain_fail) begin
        retrain_count <= '0;
      end else if (retrain_start) begin
        retrain_count <= retrain_count + RETRAIN_W'(1);
      end else if (stable_timer == STABLE_W'(STABLE_CYCLES - 1)) begin
        retrain_count <= '0;
      end
    end
  end

  // TRANSMIT CREDITS
  cred_t tx_limit;
  cred_t tx_charge;
  logic  credit_accept;

  assign credit_accept = state == LINK_UP || (state == LINK_INIT && peer_seen);

  always_ff @(posedge clk) begin
    if (srst || epoch_start) begin
      tx_limit  <= '0;
      tx_charge <= '0;
    end else begin
      if (credit_accept && rx_credit && ahead(rx_credit_value, tx_limit)) begin
        tx_limit <= rx_credit_value;
      end
      if (link.charge_valid) tx_charge <= tx_charge + CRED_W'(link.charge_cells);
    end
  end

  assign link.tx_room   = ahead(tx_limit, tx_charge) ? tx_limit - tx_charge : '0;
  assign link.tx_charge = tx_charge;

  // RECEIVE CREDITS
  cred_t rx_count;
  cred_t adv_limit;
  cred_t sent_limit;
  cred_t start_total;
  cred_t candidate;
  cell_cnt_t window;

  assign start_total = ctl.start_charge + CRED_W'(ctl.start_cells);
  assign window = (cell_cnt_t'(cfg.credit_window) < bufstat.avail_cells) ?
      cell_cnt_t'(cfg.credit_window) : bufstat.avail_cells;
  assign candidate = rx_count + CRED_W'(window);

  always_ff @(posedge clk) begin
    if (srst || epoch_start) begin
      rx_count  <= '0;
      adv_limit <= '0;
    end else begin
      if (ctl.start_valid) begin
        rx_count <= start_total;
      end else if (credit_accept && rx_charge && ahead(rx_charge_value, rx_count)) begin
        rx_count <= rx_charge_value;
      end
      if (ahead(candidate, adv_limit)) adv_limit <= candidate;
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
  logic credit_acked;

  assign refresh_period = (cfg.refresh_cycles < REFRESH_W'(CTRL_MIN_GAP)) ?
      REFRESH_W'(CTRL_MIN_GAP) : cfg.refresh_cycles;
  assign refresh_due = cfg.refresh_cycles != '0 && refresh_timer >= refresh_period;
  assign credit_acked = link.cw_ack && link.cw_type == CW_CREDIT;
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

      if (load_ready && load_credit) begin
        refresh_timer <= '0;
      end else if (refresh_timer != '1) begin
        refresh_timer <= refresh_timer + REFRESH_W'(1);
      end

      if (go_up) begin
        credit_force <= 1'b1;
      end else if (load_ready && load_credit) begin
        credit_force <= 1'b0;
      end

      if (epoch_start) begin
        sent_limit <= '0;
      end else if (load_ready && load_credit) begin
        sent_limit <= adv_limit;
      end
    end
  end

  // XOFF AND XON QUEUE
  logic xq_full;
  logic xq_empty;
  logic [XQ_W-1:0] xq_head;
  logic xq_xon;
  prefix_t xq_prefix;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XQ_COUNT_W-1:0] xq_count;  // full and empty are enough
  /* verilator lint_on UNUSEDSIGNAL */

  assign bufstat.xoff_ack = bufstat.xoff_req && !xq_full;
  assign {xq_xon, xq_prefix} = xq_head;

  pc_fifo #(
      .WIDTH(XQ_W),
      .DEPTH(XQ_DEPTH)
  ) u_xoff_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cfg.port_rst[PORT] || epoch_start),
      .push     (bufstat.xoff_ack),
      .push_data({bufstat.xoff_xon, bufstat.xoff_prefix}),
      .full     (xq_full),
      .pop      (load_ready && load_xoff),
      .pop_data (xq_head),
      .empty    (xq_empty),
      .count    (xq_count)
  );

  // WORD TO SEND
  // Priority: own INIT, INIT reply, XOFF and XON, CREDIT. The own INIT goes ahead of a
  // reply so that a peer which restarts sees it before the reply that brings it up.
  logic word_valid;
  cw_type_e word_type;
  logic [CW_BODY_W-1:0] word_body;
  logic word_drop;

  assign load_ready = !word_valid || link.cw_ack;
  assign load_init = state == LINK_INIT && init_pending;
  assign load_reply = !load_init && reply_pending && (state == LINK_INIT || state == LINK_UP);
  assign load_xoff = !load_init && !load_reply && state == LINK_UP && !epoch_start && !xq_empty;
  assign load_credit = !load_init && !load_reply && !load_xoff && state == LINK_UP &&
      !epoch_start && credit_due && gap_open;

  // A word not yet taken is withdrawn when the link leaves its state, because it
  // belongs to the old link or epoch.
  assign word_drop = !phy_link_up_i || state == LINK_DOWN || state == LINK_RETRAIN ||
      (epoch_start && word_type != CW_INIT);

  always_ff @(posedge clk) begin
    if (srst) begin
      word_valid <= 1'b0;
      word_type  <= CW_IDLE;
      word_body  <= '0;
    end else if (word_drop && !link.cw_ack) begin
      word_valid <= 1'b0;
    end else if (load_ready) begin
      word_valid <= load_init || load_reply || load_xoff || load_credit;
      word_body  <= '0;
      if (load_init || load_reply) begin
        word_type <= CW_INIT;
        word_body[BODY_RESUME_BIT] <= own_resume;
        word_body[BODY_REPLY_BIT] <= load_reply;
      end else if (load_xoff) begin
        word_type <= xq_xon ? CW_XON : CW_XOFF;
        word_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= xq_prefix.len;
        word_body[BODY_PREFIX_LSB+:ROUTE_W] <= xq_prefix.prefix;
      end else if (load_credit) begin
        word_type <= CW_CREDIT;
        word_body[BODY_CREDIT_LSB+:CRED_W] <= adv_limit;
      end
    end
  end

  assign link.cw_req  = word_valid;
  assign link.cw_type = word_type;
  assign link.cw_body = word_body;

  // ERRORS
  err_event_t next_err;

  always_comb begin
    next_err = '0;
    next_err.unit = UNIT_FC;
    if (retrain_fail) begin
      next_err.valid = 1'b1;
      next_err.code  = ERR_RETRAIN_FAIL;
      next_err.addr  = ERR_ADDR_W'(cfg.retrain_limit);
    end else if (credit_accept && rx_credit && ahead(tx_limit, rx_credit_value)) begin
      next_err.valid = 1'b1;
      next_err.code = ERR_CREDIT;
      next_err.addr = rx_credit_value;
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
