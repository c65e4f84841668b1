module link_tb;
  import pc_pkg::*;
  import link_tb_pkg::*;

  localparam int LATENCY = 24;  // channel cycles each way
  localparam int RX_BUF_CELLS = 64;
  localparam int WINDOW = 32;
  localparam int REFRESH = 256;
  localparam int WATCHDOG = 2_000_000;
  localparam int PORT_A = 2;
  localparam int PORT_B = 5;

  logic clk = 1'b0;
  logic rst_n;
  logic unit_rst_n = 1'b0;  // rst_n as the units see it, a cycle late
  int   cycle;
  int   seed;
  int   trace_from;
  int   trace_to;
  bit   directed_only;
  bit   flag_flip_only;
  int   passed;
  int   failed;

  always #5 clk = ~clk;

  always @(posedge clk) unit_rst_n <= rst_n;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    failed++;
    if (failed < 30) $display("ERROR %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) passed++;
    else fail(message);
  endfunction

  // KNOBS, set by the phases
  int corrupt_den;  // 1 word in N corrupted, 0 off
  int drop_den;  // 1 word in N dropped, 0 off
  int refuse_pct;
  bit busy_refuse[2];  // every header refused for an isolation queue bound, by receiving side
  bit refuse_next[2];  // the next header is refused, by receiving side
  bit refuse_next_busy[2];  // that refusal is for an isolation queue bound
  int bad_pct;
  int gap_pct;
  int packets_left[2];
  int xoff_den;
  int fixed_len;  // payload length of every packet, 0 random, -1 alternately 1 and 32
  int release_max = 120;  // cycles until a received packet's cells are freed, at most
  bit strict;  // no errors, NAKs or replays expected
  bit eager_pick;  // the output model picks its next head in the cycle after a header is taken
  bit room_watch;  // rooms offered to the output are checked against the headers taken
  int bad_id = -1;  // id of one packet that the output model nullifies

  // DIRECTED CHANNEL FAULTS, indexed by the receiving side
  bit blackout[2];  // every word dropped
  bit lift_on_retrain;  // the blackout ends when a retrain is requested
  int drop_start_seq[2] = '{-1, -1};
  int drop_start_left[2];
  int drop_ack_seq[2] = '{-1, -1};
  int drop_ack_left[2];
  int burst_from_seq[2] = '{-1, -1};  // every word after this START is dropped ...
  int burst_to_seq[2];  // ... up to and including this START
  bit bursting[2];
  int dropped_words[2];
  int corrupt_header_seq[2] = '{-1, -1};  // one bit of the header after this START is flipped
  bit corrupt_armed[2];
  bit flag_flip_armed[2];  // the control flag of the next header word is flipped
  int flag_flipped_at[2];
  int header_type_top = -1;  // when set, every new header carries this in bits 47:44
  int swap_seq[2] = '{-1, -1};  // START of the packet that gets one word replaced
  int swap_index[2];  // data word replaced (0 the header), the END at -1, an IDLE inside at -2
  logic [WORD_W:0] swap_word[2];  // replacement, control flag on top
  bit swap_charge[2];  // replacement is a CHARGE with the sender's charge
  bit swap_armed[2];
  int swap_data_seen[2];
  int swap_start_seq[2] = '{-1, -1};  // replacement is a START of this sequence, sender's charge
  int cut_seq[2] = '{-1, -1};  // START of the packet whose words are cut on the line
  bit cut_start[2];  // the cut takes that START too
  bit cut_to_end[2];  // the cut stops at the END or END_NULL, else at the next START
  bit cutting[2];
  logic [WORD_W:0] damaged_word[2];  // last word replaced or corrupted on purpose
  bit damaged_pending[2];
  int damaged_arrived[2];  // cycle in which it was on rx_data_i

  function automatic bit channel_keep(int s, logic ctrl, logic [63:0] data);
    logic [3:0] word_type;
    int seq;
    word_type = data[47:44];
    seq = int'(data[43:36]);
    if (blackout[s]) return 1'b0;
    if (bursting[s]) begin
      if (ctrl && word_type == CW_START && seq == burst_to_seq[s]) bursting[s] = 1'b0;
      return 1'b0;
    end
    // The word that ends a cut is kept and marked, because it meets the receiver out of frame
    if (cutting[s]) begin
      if (ctrl && (cut_to_end[s] ? word_type inside {CW_END, CW_END_NULL} : word_type == CW_START))
      begin
        cutting[s] = 1'b0;
        damaged_word[s] = {ctrl, data};
        damaged_pending[s] = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    end
    if (ctrl && word_type == CW_START && seq == cut_seq[s]) begin
      cutting[s] = 1'b1;
      cut_seq[s] = -1;
      return !cut_start[s];
    end
    if (ctrl && word_type == CW_START && seq == burst_from_seq[s]) begin
      bursting[s] = 1'b1;
      burst_from_seq[s] = -1;
      return 1'b1;
    end
    if (ctrl && word_type == CW_START && seq == drop_start_seq[s] && drop_start_left[s] > 0) begin
      drop_start_left[s]--;
      return 1'b0;
    end
    if (ctrl && word_type == CW_ACK && seq == drop_ack_seq[s] && drop_ack_left[s] > 0) begin
      drop_ack_left[s]--;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic clear_faults();
    blackout = '{1'b0, 1'b0};
    lift_on_retrain = 1'b0;
    drop_start_seq = '{-1, -1};
    drop_ack_seq = '{-1, -1};
    burst_from_seq = '{-1, -1};
    bursting = '{1'b0, 1'b0};
    corrupt_header_seq = '{-1, -1};
    corrupt_armed = '{1'b0, 1'b0};
    flag_flip_armed = '{1'b0, 1'b0};
    header_type_top = -1;
    swap_seq = '{-1, -1};
    swap_armed = '{1'b0, 1'b0};
    swap_start_seq = '{-1, -1};
    cut_seq = '{-1, -1};
    cutting = '{1'b0, 1'b0};
    bad_id = -1;
    damaged_pending = '{1'b0, 1'b0};
  endtask

  // LINK STATE, driven by the link process, or by flow control and the PHY process
  bit use_real_fc;  // the ports' own flow control units in place of the model
  logic phy_up[2];
  logic phy_retrain[2];
  int phy_retrains;
  logic link_up_v[2];
  logic restart_v[2];
  logic resume_v[2];
  bit bounce_req;
  bit bounce_restart;
  bit bouncing;
  int reset_side = -1;  // port held in soft reset during the next bounce
  bit model_rst[2];
  int retrains;
  bit replay_dbe_pending[2];

  // SCOREBOARD, indexed by the sending side
  packet sent_q[2][$];
  int loss_ok_below[2];  // packet ids below this may be lost at a sequence restart
  int next_id[2];
  int delivered[2];
  int lost[2];
  int bad_seen[2];
  int refused[2];
  int accepted[2];
  int rx_pkt_count[2];
  int nak_words[2];
  int last_nak_cycle[2];
  int last_nak_seq[2];
  int ack_words[2];
  int end_words[2];
  int tx_pkt_count[2];
  int replays[2];
  int charge_words[2];
  int sbe_addr[2][$];
  int dbe_addr[2][$];
  int err_count[2][3][32];  // side, unit (0 lrx, 1 ltx, 2 fc), code
  logic [43:0] fc_expect[2][$];  // XOFF and XON that entered the channel towards this side
  int fc_lost[2];
  int fc_seen[2];
  int occupancy[2];
  bit outq_idle[2];
  int room_words[2];
  int room_cells[2];
  int header_taken[2];
  int header_latency[2];
  int min_header_latency[2] = '{1000, 1000};  // offered header to its word on the link
  int offered_q[2][$];  // offer cycles of headers taken, until they show on the link

  // WIRE COUNTS while the link is up, indexed by the sending side
  int wire_payload[2];
  int wire_headers[2];
  int wire_idle[2];
  int wire_starts[2];
  int wire_ends[2];
  int wire_acks[2];
  int wire_credits[2];  // CREDIT words and ACKs carrying a limit
  int wire_other[2];
  int retrain_asked[2];  // cycles with a retrain request
  int busy_naks[2];
  bit ack_watch[2];  // the next ACK is recorded in first_ack_seq
  int first_ack_seq[2];
  int rx_discards[2];  // receiver discard pulses, by receiving side
  int cw_taken[2];  // control words passed on by the receiver, by receiving side
  int restart_pulses[2];
  int resume_pulses[2];
  bit first_start_due[2];  // the next START is the first after a sequence restart
  int first_start_seq[2];
  int first_start_charge[2];

  // LEVEL VALUES ON THE WIRE since the last sequence restart, indexed by the sending side
  int last_ack_value[2];  // sequence of the last ACK or NAK
  int last_credit_value[2];  // last credit limit, CREDIT or ACK with the credit field
  int good_ends[2];  // END words, the partner's expected sequence in a clean run
  int received_count[2];  // charge of the last START plus its cells, the partner's R

  // CONFIGURATION
  pc_cfg_if cfg ();

  initial begin
    cfg.iso_en = 1'b1;
    cfg.xoff_cells = 9'(DEF_XOFF_CELLS);
    cfg.xon_cells = 9'(DEF_XON_CELLS);
    cfg.out_xoff_cells = 9'(DEF_OUT_XOFF_CELLS);
    cfg.out_xon_cells = 9'(DEF_OUT_XON_CELLS);
    cfg.credit_window = 8'(WINDOW);
    cfg.refresh_cycles = 16'(REFRESH);
    cfg.ack_timeout = 16'd400;
    cfg.hol_timeout = 16'(DEF_HOL_TIMEOUT);
    cfg.residency = RESIDENCY_W'(DEF_RESIDENCY);
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    cfg.port_rst = '0;
    cfg.port_fence = '0;
  end

  // PORTS
  logic [WORD_W-1:0] tx_data[2];
  logic tx_ctrl[2];
  logic [WORD_W-1:0] rx_data[2];
  logic rx_ctrl[2];
  logic rx_valid[2];

  pc_fclink_if fcl[2] ();
  pc_linkctl_if lc[2] ();
  pc_rxpkt_if rxp[2] ();
  pc_txpkt_if txp[2] ();
  pc_stat_if st[2] ();
  pc_err_if err_rx[2] ();
  pc_err_if err_tx[2] ();

  pc_lrx #(
      .PORT(PORT_A)
  ) u_lrx_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_data_i (rx_data[0]),
      .rx_ctrl_i (rx_ctrl[0]),
      .rx_valid_i(rx_valid[0]),
      .cfg       (cfg),
      .link      (fcl[0]),
      .ctl       (lc[0]),
      .pkt       (rxp[0]),
      .stat      (st[0]),
      .err       (err_rx[0])
  );

  pc_ltx #(
      .PORT(PORT_A)
  ) u_ltx_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_data_o(tx_data[0]),
      .tx_ctrl_o(tx_ctrl[0]),
      .cfg      (cfg),
      .link     (fcl[0]),
      .ctl      (lc[0]),
      .pkt      (txp[0]),
      .stat     (st[0]),
      .err      (err_tx[0])
  );

  pc_lrx #(
      .PORT(PORT_B)
  ) u_lrx_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_data_i (rx_data[1]),
      .rx_ctrl_i (rx_ctrl[1]),
      .rx_valid_i(rx_valid[1]),
      .cfg       (cfg),
      .link      (fcl[1]),
      .ctl       (lc[1]),
      .pkt       (rxp[1]),
      .stat      (st[1]),
      .err       (err_rx[1])
  );

  pc_ltx #(
      .PORT(PORT_B)
  ) u_ltx_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_data_o(tx_data[1]),
      .tx_ctrl_o(tx_ctrl[1]),
      .cfg      (cfg),
      .link     (fcl[1]),
      .ctl      (lc[1]),
      .pkt      (txp[1]),
      .stat     (st[1]),
      .err      (err_tx[1])
  );

  // XOFF REQUESTS OF THE INPUT QUEUES
  // Driven by the latency test as the input queues drive them: a request stays up until it is
  // acknowledged and is taken at the end of the cycle of the acknowledge. Side 0 sends, and the
  // tracked prefix is followed to the receiver of side 1.
  logic xoff_req_d[2] = '{1'b0, 1'b0};
  prefix_t xoff_prefix_d[2];
  logic xoff_ack_w[2];
  bit xoff_track;
  prefix_t xoff_tracked;
  int xoff_req_at;  // first cycle of the request
  int xoff_taken_at;
  int xoff_line_at;  // on tx_data_o of side 0
  int xoff_rx_at;  // on rx_data_i of side 1
  int xoff_decoded_at;  // shown to flow control and the output queues of side 1

  function automatic bit tracked_body(logic [CW_BODY_W-1:0] body);
    return body[BODY_PLEN_LSB+:PLEN_TURNS_W] == xoff_tracked.len
        && body[BODY_PREFIX_LSB+:ROUTE_W] == xoff_tracked.prefix;
  endfunction

  always @(posedge clk) begin
    if (xoff_track) begin
      if (xoff_req_at < 0 && xoff_req_d[0]) xoff_req_at = cycle;
      if (xoff_taken_at < 0 && xoff_req_d[0] && xoff_ack_w[0] && xoff_prefix_d[0] == xoff_tracked)
        xoff_taken_at = cycle;
      if (xoff_line_at < 0 && tx_ctrl[0] && tx_data[0][47:44] == CW_XOFF
          && tracked_body(tx_data[0][CW_BODY_W-1:0]))
        xoff_line_at = cycle;
      if (xoff_rx_at < 0 && rx_valid[1] && rx_ctrl[1] && rx_data[1][47:44] == CW_XOFF
          && tracked_body(rx_data[1][CW_BODY_W-1:0]))
        xoff_rx_at = cycle;
      if (xoff_decoded_at < 0 && lc[1].cw_valid && lc[1].cw_type == CW_XOFF
          && tracked_body(lc[1].cw_body))
        xoff_decoded_at = cycle;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_side
    localparam int OTHER = 1 - s;

    // CHANNEL FROM THE OTHER SIDE'S TRANSMITTER
    logic [WORD_W-1:0] line_data[LATENCY];
    logic line_ctrl[LATENCY];
    logic line_valid[LATENCY];

    always @(posedge clk) begin
      logic [WORD_W:0] word;
      logic up;
      logic keep;
      word = {tx_ctrl[OTHER], tx_data[OTHER]};
      up   = use_real_fc ? (phy_up[0] && phy_up[1]) : (link_up_v[0] && link_up_v[1]);
      keep = up;
      if (up && tx_ctrl[OTHER] && tx_data[OTHER][47:44] inside {CW_XOFF, CW_XON})
        fc_expect[s].push_back({tx_data[OTHER][47:44], tx_data[OTHER][39:0]});
      if (corrupt_den != 0 && $urandom_range(corrupt_den - 1, 0) == 0) begin
        int flips;
        flips = $urandom_range(3, 1);
        for (int f = 0; f < flips; f++) word[$urandom_range(WORD_W, 0)] ^= 1'b1;
      end
      if (up && tx_ctrl[OTHER] && tx_data[OTHER][47:44] == CW_START
          && int'(tx_data[OTHER][43:36]) == corrupt_header_seq[s]) begin
        corrupt_armed[s] = 1'b1;
        corrupt_header_seq[s] = -1;
      end else if (up && corrupt_armed[s] && !tx_ctrl[OTHER]) begin
        word[40] ^= 1'b1;
        corrupt_armed[s] = 1'b0;
        damaged_word[s] = word;
        damaged_pending[s] = 1'b1;
      end else if (up && flag_flip_armed[s] && !tx_ctrl[OTHER]) begin
        word[WORD_W] ^= 1'b1;
        flag_flip_armed[s] = 1'b0;
        flag_flipped_at[s] = cycle;
      end
      if (up && tx_ctrl[OTHER] && tx_data[OTHER][47:44] == CW_START
          && int'(tx_data[OTHER][43:36]) == swap_seq[s]) begin
        swap_armed[s] = 1'b1;
        swap_seq[s] = -1;
        swap_data_seen[s] = 0;
      end else if (up && swap_armed[s]) begin
        bit hit;
        if (tx_ctrl[OTHER] && swap_index[s] == -2) begin
          hit = tx_data[OTHER][47:44] == CW_IDLE;
          if (tx_data[OTHER][47:44] inside {CW_END, CW_END_NULL}) swap_armed[s] = 1'b0;
        end else if (tx_ctrl[OTHER]) begin
          hit = swap_index[s] == -1 && tx_data[OTHER][47:44] inside {CW_END, CW_END_NULL};
        end else begin
          hit = swap_index[s] == swap_data_seen[s];
          swap_data_seen[s]++;
        end
        if (hit) begin
          word = swap_word[s];
          if (swap_charge[s])
            word = {1'b1, make_ctrl(CW_CHARGE, 44'(fcl[OTHER].tx_charge) << BODY_CHARGE_LSB)};
          if (swap_start_seq[s] >= 0) begin
            logic [CW_BODY_W-1:0] body;
            body = (44'(swap_start_seq[s]) << BODY_SEQ_LSB)
                | (44'(fcl[OTHER].tx_charge) << BODY_CHARGE_LSB);
            word = {1'b1, make_ctrl(CW_START, body)};
          end
          damaged_word[s] = word;
          swap_armed[s] = 1'b0;
          damaged_pending[s] = 1'b1;
        end
      end
      if (drop_den != 0 && $urandom_range(drop_den - 1, 0) == 0) keep = 1'b0;
      if (up && !channel_keep(s, tx_ctrl[OTHER], tx_data[OTHER])) begin
        keep = 1'b0;
        dropped_words[s]++;
      end
      for (int i = LATENCY - 1; i > 0; i--) begin
        line_data[i]  <= line_data[i-1];
        line_ctrl[i]  <= line_ctrl[i-1];
        line_valid[i] <= line_valid[i-1] && up;
      end
      line_data[0]  <= word[WORD_W-1:0];
      line_ctrl[0]  <= word[WORD_W];
      line_valid[0] <= keep && unit_rst_n;
    end

    assign rx_data[s] = line_data[LATENCY-1];
    assign rx_ctrl[s] = line_ctrl[LATENCY-1];
    assign rx_valid[s] = line_valid[LATENCY-1] === 1'b1;

    always @(posedge clk) begin
      if (damaged_pending[s] && rx_valid[s] && {rx_ctrl[s], rx_data[s]} == damaged_word[s]) begin
        damaged_arrived[s] = cycle;
        damaged_pending[s] = 1'b0;
      end
    end

    assign room_words[s] = int'(txp[s].room_words);
    assign room_cells[s] = int'(fcl[s].tx_room);

    // FLOW CONTROL MODEL
    cred_t charge;
    cred_t limit;
    cred_t rx_count;
    cred_t adv_limit;
    bit credit_owed;
    int last_credit;
    int last_refresh;
    logic [3:0] fc_type_q[$];
    logic [43:0] fc_body_q[$];

    function automatic bit ahead(cred_t a, cred_t b);
      return $signed(a - b) > 0;
    endfunction

    // FLOW CONTROL, the model or the port's own unit
    cred_t m_tx_room;
    cred_t m_tx_charge;
    logic m_cw_req;
    cw_type_e m_cw_type;
    logic [CW_BODY_W-1:0] m_cw_body;
    cell_cnt_t avail_q;

    pc_fclink_if fcr ();
    pc_bufstat_if bst ();
    pc_err_if err_fc ();

    assign fcl[s].link_up = use_real_fc ? fcr.link_up : link_up_v[s];
    assign fcl[s].seq_restart = use_real_fc ? fcr.seq_restart : restart_v[s];
    assign fcl[s].resume = use_real_fc ? fcr.resume : resume_v[s];
    assign fcl[s].phy_up = use_real_fc ? fcr.phy_up : link_up_v[s];
    assign fcl[s].retrain = use_real_fc ? fcr.retrain : 1'b0;
    assign fcl[s].tx_room = use_real_fc ? fcr.tx_room : m_tx_room;
    assign fcl[s].tx_charge = use_real_fc ? fcr.tx_charge : m_tx_charge;
    assign fcl[s].cw_req = use_real_fc ? fcr.cw_req : m_cw_req;
    assign fcl[s].cw_type = use_real_fc ? fcr.cw_type : m_cw_type;
    assign fcl[s].cw_body = use_real_fc ? fcr.cw_body : m_cw_body;
    assign fcr.retrain_req = fcl[s].retrain_req;
    assign fcr.restart_req = fcl[s].restart_req;
    assign fcr.charge_valid = fcl[s].charge_valid;
    assign fcr.charge_cells = fcl[s].charge_cells;
    assign fcr.cw_ready = fcl[s].cw_ready && use_real_fc;
    assign bst.avail_cells = avail_q;
    assign bst.xoff_req = xoff_req_d[s];
    assign bst.xoff_xon = 1'b0;
    assign bst.xoff_prefix = xoff_prefix_d[s];
    assign xoff_ack_w[s] = bst.xoff_ack;

    always @(posedge clk) begin
      avail_q <= (occupancy[s] >= RX_BUF_CELLS) ? '0 : cell_cnt_t'(RX_BUF_CELLS - occupancy[s]);
    end

    pc_fc #(
        .PORT(s == 0 ? PORT_A : PORT_B)
    ) u_fc (
        .clk          (clk),
        .rst_n        (rst_n && use_real_fc),
        .phy_link_up_i(phy_up[s]),
        .phy_retrain_o(phy_retrain[s]),
        .cfg          (cfg),
        .link         (fcr),
        .ctl          (lc[s]),
        .bufstat      (bst),
        .err          (err_fc)
    );

    always @(posedge clk) begin
      if (unit_rst_n && use_real_fc && err_fc.ev.valid) err_count[s][2][err_fc.ev.code]++;
    end

    always @(posedge clk) begin
      if (!unit_rst_n) begin
        charge = '0;
        limit = '0;
        rx_count = '0;
        adv_limit = '0;
        credit_owed = 1'b0;
        last_credit = 0;
        last_refresh = 0;
        fc_type_q.delete();
        fc_body_q.delete();
        m_tx_room <= '0;
        m_tx_charge <= '0;
        m_cw_req <= 1'b0;
        m_cw_type <= CW_IDLE;
        m_cw_body <= '0;
      end else if (!use_real_fc) begin
        cred_t new_limit;
        int avail;

        if (fcl[s].seq_restart) begin
          charge = '0;
          limit = '0;
          rx_count = '0;
          adv_limit = '0;
        end
        if (fcl[s].charge_valid) charge = charge + cred_t'(fcl[s].charge_cells);

        // Transmit limit from CREDIT words and ACKs carrying credit
        if (lc[s].cw_valid && lc[s].cw_type == CW_CREDIT && ahead(lc[s].cw_body[15:0], limit))
          limit = lc[s].cw_body[15:0];
        if (lc[s].cw_valid && lc[s].cw_type == CW_ACK && lc[s].cw_body[16] && ahead(
                lc[s].cw_body[15:0], limit
            ))
          limit = lc[s].cw_body[15:0];

        // Receive side count and the limit it advertises
        // Received count from accepted STARTs and from CHARGE, forward only
        if (lc[s].start_valid) begin
          if (ahead(rx_count, lc[s].start_charge))
            fail($sformatf(
                 "side %0d: START charge %0d behind the received count %0d",
                 s,
                 lc[s].start_charge,
                 rx_count
                 ));
          rx_count = lc[s].start_charge + cred_t'(lc[s].start_cells);
        end
        if (lc[s].cw_valid && lc[s].cw_type == CW_CHARGE && ahead(lc[s].cw_body[35:20], rx_count))
          rx_count = lc[s].cw_body[35:20];

        // Every START, first or replayed, needs credits for its cells
        if (fcl[s].charge_valid && cred_t'(fcl[s].charge_cells) > fcl[s].tx_room)
          fail($sformatf(
               "side %0d: START of %0d cells with a room of %0d",
               s,
               fcl[s].charge_cells,
               fcl[s].tx_room
               ));
        avail = RX_BUF_CELLS - occupancy[s];
        if (avail < 0) avail = 0;
        new_limit = rx_count + cred_t'((avail < WINDOW) ? avail : WINDOW);
        if (ahead(new_limit, adv_limit)) begin
          adv_limit = new_limit;
          if (cycle - last_credit >= CTRL_MIN_GAP) credit_owed = 1'b1;
        end
        if (cycle - last_refresh >= REFRESH) begin
          credit_owed  = 1'b1;
          last_refresh = cycle;
        end

        // Requests taken by the transmitter
        if (fcl[s].cw_req && fcl[s].cw_ready) begin
          if (fcl[s].cw_type == CW_CREDIT) begin
            credit_owed = 1'b0;
            last_credit = cycle;
          end else begin
            void'(fc_type_q.pop_front());
            void'(fc_body_q.pop_front());
          end
        end

        if (xoff_den != 0 && fc_type_q.size() < 4 && $urandom_range(xoff_den - 1, 0) == 0) begin
          logic [43:0] body;
          body = '0;
          body[33:30] = 4'($urandom_range(10, 1));
          body[29:0] = 30'($urandom());
          fc_type_q.push_back($urandom_range(1, 0) ? CW_XOFF : CW_XON);
          fc_body_q.push_back(body);
        end

        m_tx_charge <= charge;
        m_tx_room   <= ahead(limit, charge) ? limit - charge : '0;
        if (credit_owed) begin
          m_cw_req  <= 1'b1;
          m_cw_type <= CW_CREDIT;
          m_cw_body <= 44'(adv_limit);
        end else if (fc_type_q.size() > 0) begin
          m_cw_req  <= 1'b1;
          m_cw_type <= cw_type_e'(fc_type_q[0]);
          m_cw_body <= fc_body_q[0];
        end else begin
          m_cw_req <= 1'b0;
        end
      end
    end

    // XOFF and XON must arrive in order, and in a clean run all of them
    always @(posedge clk) begin
      if (unit_rst_n && lc[s].cw_valid && lc[s].cw_type inside {CW_XOFF, CW_XON}) begin
        logic [43:0] seen;
        bit found;
        seen  = {lc[s].cw_type, lc[s].cw_body[39:0]};
        found = 1'b0;
        while (fc_expect[s].size() > 0 && !found) begin
          if (fc_expect[s][0] == seen) found = 1'b1;
          else fc_lost[s]++;
          void'(fc_expect[s].pop_front());
        end
        if (found) fc_seen[s]++;
        else fail($sformatf("side %0d: XOFF/XON word %h was never requested", s, seen));
      end
    end

    // OUTPUT QUEUE MODEL, the source of packets on this side
    packet current;
    packet upcoming;  // picked while the current packet streams, eager mode only
    bit upcoming_fit;
    int word_index;
    int cooldown;
    int offered_at;

    function automatic packet make_packet();
      int len;
      packet made;
      len = $urandom_range(MAX_PLEN, 1);
      if ($urandom_range(3, 0) == 0) len = $urandom_range(2, 1);
      if (fixed_len > 0) len = fixed_len;
      if (fixed_len < 0) len = (next_id[s] % 2 == 0) ? 1 : MAX_PLEN;
      made = new(next_id[s], len, $urandom_range(99, 0) < bad_pct || next_id[s] == bad_id);
      if (header_type_top >= 0) begin
        made.hdr[47:44] = 4'(header_type_top);
        made.hdr[63:48] = ref_crc16_48(made.hdr[47:0]);
      end
      next_id[s]++;
      packets_left[s]--;
      return made;
    endfunction

    always @(posedge clk) begin
      if (!unit_rst_n || model_rst[s]) begin
        current = null;
        upcoming = null;
        upcoming_fit = 1'b0;
        word_index = 0;
        cooldown = 0;
        txp[s].valid <= 1'b0;
        txp[s].sop   <= 1'b0;
        txp[s].eop   <= 1'b0;
        txp[s].bad   <= 1'b0;
        txp[s].crc   <= '0;
        txp[s].data  <= '0;
        txp[s].cells <= '0;
        outq_idle[s] = 1'b1;
      end else begin
        // Word taken at this edge
        if (txp[s].valid && txp[s].ready) begin
          if (word_index == 0) begin
            sent_q[s].push_back(current);
            if (trace_from > 0 && cycle >= trace_from && cycle <= trace_to)
              $display("%0d outq%0d taken id %0d bad %0d", cycle, s, current.id, current.bad);
            header_taken[s] = cycle;
            if (strict) offered_q[s].push_back(offered_at);
          end
          if (word_index == current.len()) begin
            current  = null;
            cooldown = 1;
          end
          word_index++;
        end

        // EAGER PICK
        // Like the output queues, the next head is picked on the room of the cycles after the
        // header of the current packet was taken, and is offered once the current one ends.
        if (upcoming != null && !upcoming_fit && int'(txp[s].room_cells) >= upcoming.cells() &&
            int'(txp[s].room_words) >= upcoming.len() + 1)
          upcoming_fit = 1'b1;
        if (eager_pick && current != null && word_index > 0 && upcoming == null &&
            packets_left[s] > 0)
          upcoming = make_packet();
        if (current == null && upcoming != null) begin
          current = upcoming;
          word_index = upcoming_fit ? 0 : -1;
          if (upcoming_fit) offered_at = cycle + 1;
          upcoming = null;
          upcoming_fit = 1'b0;
          cooldown = 0;
        end

        // New head, selected only with room for all of it
        if (current == null && cooldown == 0 && packets_left[s] > 0) begin
          current = make_packet();
          word_index = -1;
        end
        if (cooldown > 0) cooldown--;
        if (current != null && word_index == -1 && int'(txp[s].room_cells) >= current.cells() &&
            int'(txp[s].room_words) >= current.len() + 1) begin
          word_index = 0;
          offered_at = cycle + 1;
        end

        // Present the next word, with gaps inside the payload
        txp[s].valid <= 1'b0;
        if (current != null && word_index >= 0) begin
          if (word_index == 0 || $urandom_range(99, 0) >= gap_pct) begin
            txp[s].valid <= 1'b1;
            txp[s].sop   <= (word_index == 0);
            txp[s].cells <= pkt_cells_t'(current.cells());
            txp[s].data  <= (word_index == 0) ? current.hdr : current.payload[word_index-1];
            txp[s].eop   <= (word_index == current.len());
            txp[s].bad   <= current.bad;
            txp[s].crc   <= current.crc;
          end
        end
        outq_idle[s] = (current == null);
      end
    end

    // ROOM WATCH
    // From the cycle after a header is taken, the rooms offered to the output leave out its
    // cells and words. Returns may lag, so the model's limit and the ACKs seen so far bound the
    // rooms from above. Packets carry sequences from 0 after the restart that starts a test.
    cred_t taken_cells;
    int taken_words[$];
    int oldest_seq;

    always @(posedge clk) begin
      if (!unit_rst_n || fcl[s].seq_restart) begin
        taken_cells = '0;
        taken_words.delete();
        oldest_seq = 0;
      end else begin
        if (lc[s].cw_valid && lc[s].cw_type inside {CW_ACK, CW_NAK}) begin
          int step;
          step = (int'(lc[s].cw_body[BODY_SEQ_LSB+:LSEQ_W]) - oldest_seq + 256) % 256;
          if (step <= taken_words.size()) begin
            repeat (step) void'(taken_words.pop_front());
            oldest_seq = (oldest_seq + step) % 256;
          end
        end
        if (txp[s].valid && txp[s].ready && txp[s].sop) begin
          taken_cells = taken_cells + cred_t'(txp[s].cells);
          taken_words.push_back(int'(txp[s].data[35:30]) + 1);
        end
      end
    end

    always @(negedge clk) begin
      if (unit_rst_n && room_watch && !use_real_fc && fcl[s].link_up) begin
        int words;
        words = 0;
        foreach (taken_words[i]) words += taken_words[i];
        check(!ahead(cred_t'(txp[s].room_cells) + taken_cells, limit), $sformatf(
              "side %0d: room of %0d cells, limit %0d, %0d cells taken", s, txp[s].room_cells,
              limit, taken_cells));
        check(int'(txp[s].room_words) + words <= REPLAY_WORDS, $sformatf(
              "side %0d: room of %0d words with %0d words taken and not acknowledged", s,
              txp[s].room_words, words));
      end
    end

    // LATENCY: the header word reached rx_data_i three cycles before hdr_valid
    logic [WORD_W-1:0] rx_history[3];
    logic rx_history_data[3];

    always @(posedge clk) begin
      if (unit_rst_n && rxp[s].hdr_valid) begin
        check(rx_history_data[2] && rx_history[2][29:0] == rxp[s].route_in, $sformatf(
              "side %0d: header not 3 cycles after rx_data_i", s));
      end
      for (int i = 2; i > 0; i--) begin
        rx_history[i] = rx_history[i-1];
        rx_history_data[i] = rx_history_data[i-1];
      end
      rx_history[0] = rx_data[s];
      rx_history_data[0] = rx_valid[s] && !rx_ctrl[s];
    end

    // RECEIVE SINK, in place of the input queues
    typedef enum {
      SINK_IDLE,
      SINK_PENDING,
      SINK_OPEN,
      SINK_REFUSED
    } sink_state_e;

    sink_state_e sink_state;
    logic [63:0] got_hdr;
    logic [29:0] got_route;
    logic [2:0] got_port;
    logic [63:0] got_words[$];
    int release_cycle[$];
    int release_cells[$];

    function automatic void deliver(logic [31:0] end_crc);
      bit matched;
      matched = 1'b0;
      while (sent_q[OTHER].size() > 0 && !matched) begin
        packet expected;
        expected = sent_q[OTHER][0];
        if (expected.bad) begin
          void'(sent_q[OTHER].pop_front());
        end else if (got_route == expected.hdr[29:0] && got_words == expected.payload &&
                     got_hdr[47:30] == expected.hdr[47:30]) begin
          logic [29:0] shifted;
          shifted = {3'b000, expected.hdr[29:3]};
          matched = 1'b1;
          void'(sent_q[OTHER].pop_front());
          delivered[OTHER]++;
          check(got_hdr[29:0] == shifted, $sformatf("side %0d: route not shifted", s));
          check(got_port == expected.hdr[2:0], $sformatf("side %0d: wrong out_port", s));
          check(got_hdr[63:48] == ref_crc16_48(got_hdr[47:0]), $sformatf(
                "side %0d: header CRC not regenerated", s));
          check(end_crc == expected.crc, $sformatf("side %0d: END CRC differs", s));
          check(ref_crc32_words(got_words) == end_crc, $sformatf(
                "side %0d: delivered with a failing CRC-32", s));
        end else if (expected.id < loss_ok_below[OTHER]) begin
          void'(sent_q[OTHER].pop_front());
          lost[OTHER]++;
        end else begin
          int where;
          where = -1;
          for (int i = 0; i < sent_q[OTHER].size(); i++)
          if (where < 0 && sent_q[OTHER][i].hdr[29:0] == got_route) where = i;
          fail($sformatf(
               "side %0d: packet %0d expected, got another (len %0d, found at %0d id %0d, payload match %0d, hdr match %0d)",
               s,
               expected.id,
               got_words.size(),
               where,
               where >= 0 ? sent_q[OTHER][where].id : -1,
               where >= 0 ? (sent_q[OTHER][where].payload == got_words) : 0,
               got_route == expected.hdr[29:0]
               ));
          void'(sent_q[OTHER].pop_front());
          matched = 1'b1;
        end
      end
      if (!matched) fail($sformatf("side %0d: delivery with nothing outstanding", s));
    endfunction

    always @(posedge clk) begin
      if (!unit_rst_n || model_rst[s]) begin
        sink_state   = SINK_IDLE;
        occupancy[s] = 0;
        release_cycle.delete();
        release_cells.delete();
        rxp[s].hdr_resp_valid <= 1'b0;
        rxp[s].hdr_accept <= 1'b0;
        rxp[s].hdr_busy <= 1'b0;
      end else begin
        bit response_cycle;
        response_cycle = rxp[s].hdr_resp_valid;

        // Cells drain downstream some time after the packet ends
        while (release_cycle.size() > 0 && release_cycle[0] <= cycle) begin
          occupancy[s] -= release_cells[0];
          void'(release_cycle.pop_front());
          void'(release_cells.pop_front());
        end

        if (rxp[s].hdr_resp_valid) begin
          if (sink_state != SINK_PENDING) fail($sformatf("side %0d: response without header", s));
          sink_state = rxp[s].hdr_accept ? SINK_OPEN : SINK_REFUSED;
          if (rxp[s].hdr_accept) accepted[s]++;
        end

        if (rxp[s].data_valid) begin
          if (sink_state == SINK_OPEN) begin
            got_words.push_back(rxp[s].data);
            if (got_words.size() > int'(got_hdr[35:30]))
              fail($sformatf("side %0d: more payload words than the length", s));
          end else if (!(sink_state == SINK_REFUSED && response_cycle)) begin
            fail($sformatf("side %0d: payload word outside an accepted packet", s));
          end
        end

        if (rxp[s].end_valid) begin
          if (sink_state == SINK_OPEN) begin
            if (rxp[s].end_bad) bad_seen[OTHER]++;
            else if (got_words.size() != int'(got_hdr[35:30]))
              fail($sformatf(
                   "side %0d: good END after %0d of %0d words",
                   s,
                   got_words.size(),
                   int'(got_hdr[35:30])
                   ));
            else deliver(rxp[s].end_crc);
            release_cycle.push_back(cycle + (rxp[s].end_bad ? 1 : $urandom_range(release_max, 4)));
            release_cells.push_back((int'(got_hdr[35:30]) + 3) / 4);
            sink_state = SINK_IDLE;
          end else if (!(sink_state == SINK_REFUSED && response_cycle)) begin
            fail($sformatf("side %0d: END outside an accepted packet", s));
          end
        end

        rxp[s].hdr_resp_valid <= 1'b0;
        if (rxp[s].hdr_valid) begin
          int cells;
          bit accept;
          if (sink_state == SINK_OPEN) fail($sformatf("side %0d: header inside a packet", s));
          sink_state = SINK_PENDING;
          got_hdr = rxp[s].hdr;
          got_route = rxp[s].route_in;
          got_port = rxp[s].out_port;
          got_words.delete();
          cells  = (int'(rxp[s].hdr.len) + 3) / 4;
          // The input queues refuse every header of a fenced port, without the busy bit
          accept = (occupancy[s] + cells <= RX_BUF_CELLS) && ($urandom_range(99, 0) >= refuse_pct) &&
              !busy_refuse[s] && !refuse_next[s] && !cfg.port_fence[s == 0 ? PORT_A : PORT_B];
          if (accept) begin
            occupancy[s] += cells;
          end else begin
            refused[s]++;
          end
          rxp[s].hdr_resp_valid <= 1'b1;
          rxp[s].hdr_accept <= accept;
          rxp[s].hdr_busy <= !accept && (busy_refuse[s] || refuse_next_busy[s]);
          refuse_next[s] = 1'b0;
          refuse_next_busy[s] = 1'b0;
        end



      end
    end

    // WIRE MONITOR ON THIS SIDE'S TRANSMITTER
    bit header_next;
    int last_ack;
    int last_nak;
    bit charge_due;
    cred_t charge_expect;
    bit in_reset;
    int open_seq;

    bit header_charge_due;
    int header_charge;

    always @(posedge clk) begin
      if (!unit_rst_n || fcl[0].seq_restart || fcl[1].seq_restart) begin
        last_ack_value[s] = 0;
        last_credit_value[s] = 0;
        good_ends[s] = 0;
        received_count[s] = 0;
        header_charge_due = 1'b0;
      end else if (fcl[s].link_up) begin
        if (!tx_ctrl[s] && header_charge_due) begin
          received_count[s] = (header_charge + (int'(tx_data[s][35:30]) + 3) / 4) % 65536;
          header_charge_due = 1'b0;
        end else if (tx_ctrl[s]) begin
          case (tx_data[s][47:44])
            CW_START: begin
              header_charge = int'(tx_data[s][BODY_CHARGE_LSB+:CRED_W]);
              header_charge_due = 1'b1;
            end
            CW_END: good_ends[s]++;
            CW_ACK, CW_NAK: begin
              last_ack_value[s] = int'(tx_data[s][BODY_SEQ_LSB+:LSEQ_W]);
              if (tx_data[s][47:44] == CW_ACK && tx_data[s][BODY_CRVALID_BIT])
                last_credit_value[s] = int'(tx_data[s][BODY_CREDIT_LSB+:CRED_W]);
            end
            CW_CREDIT: last_credit_value[s] = int'(tx_data[s][BODY_CREDIT_LSB+:CRED_W]);
            default: ;
          endcase
        end
      end
    end

    always @(posedge clk) begin
      if (!unit_rst_n) begin
        last_ack   = -100;
        last_nak   = -100;
        last_nak_cycle[s] = -100;
        charge_due = 1'b0;
      end else begin
        logic [3:0] word_type;
        word_type = tx_data[s][47:44];
        if (fcl[s].retrain_req) retrain_asked[s]++;
        if (fcl[s].seq_restart || !strict) offered_q[s].delete();
        if (fcl[s].link_up && !tx_ctrl[s]) begin
          if (header_next) wire_headers[s]++;
          else wire_payload[s]++;
          if (header_next && offered_q[s].size() > 0) begin
            header_latency[s] = cycle - offered_q[s].pop_front();
            if (header_latency[s] < min_header_latency[s])
              min_header_latency[s] = header_latency[s];
          end
          header_next = 1'b0;
        end else if (fcl[s].link_up) begin
          case (word_type)
            CW_IDLE: wire_idle[s]++;
            CW_START: begin
              wire_starts[s]++;
              header_next = 1'b1;
            end
            CW_END, CW_END_NULL: wire_ends[s]++;
            CW_ACK: begin
              wire_acks[s]++;
              if (tx_data[s][BODY_CRVALID_BIT]) wire_credits[s]++;
            end
            CW_CREDIT: wire_credits[s]++;
            default: wire_other[s]++;
          endcase
        end
        if (tx_ctrl[s]) begin
          if (tx_data[s][63:48] != ~ref_crc16_48(tx_data[s][47:0]))
            fail($sformatf("side %0d: control word sent with a bad CRC-16", s));
          if (word_type == CW_ACK) begin
            ack_words[s]++;
            if (ack_watch[s]) first_ack_seq[s] = int'(tx_data[s][43:36]);
            ack_watch[s] = 1'b0;
            if (cycle - last_ack < CTRL_MIN_GAP) fail($sformatf("side %0d: ACKs too close", s));
            last_ack = cycle;
          end
          if (word_type == CW_NAK) begin
            nak_words[s]++;
            if (tx_data[s][BODY_BUSY_BIT]) busy_naks[s]++;
            if (cycle - last_nak < CTRL_MIN_GAP) fail($sformatf("side %0d: NAKs too close", s));
            last_nak = cycle;
            last_nak_cycle[s] = cycle;
            last_nak_seq[s] = int'(tx_data[s][43:36]);
          end
          if (word_type == CW_START) begin
            open_seq = int'(tx_data[s][43:36]);
            if (first_start_due[s]) begin
              first_start_seq[s] = int'(tx_data[s][43:36]);
              first_start_charge[s] = int'(tx_data[s][35:20]);
              first_start_due[s] = 1'b0;
            end
          end
          if (word_type == CW_CHARGE) charge_words[s]++;
          if (word_type inside {CW_END, CW_END_NULL}) begin
            end_words[s]++;
            if (int'(tx_data[s][43:36]) != open_seq)
              fail($sformatf(
                   "side %0d: END carries sequence %0d, its START %0d",
                   s,
                   tx_data[s][43:36],
                   open_seq
                   ));
          end
        end

        if (trace_from > 0 && cycle >= trace_from && cycle <= trace_to) begin
          if (tx_ctrl[s] && tx_data[s][47:44] != 0)
            $display(
                "%0d tx%0d type %0d seq %0d body %h",
                cycle,
                s,
                tx_data[s][47:44],
                tx_data[s][43:36],
                tx_data[s][43:0]
            );
          else if (!tx_ctrl[s]) $display("%0d tx%0d data %h", cycle, s, tx_data[s]);
          if (rx_valid[s]) $display("%0d rx%0d ctrl %0d %h", cycle, s, rx_ctrl[s], rx_data[s]);
          else $display("%0d rx%0d dropped", cycle, s);
          if (err_rx[s].ev.valid) $display("%0d lrx%0d err %0d", cycle, s, err_rx[s].ev.code);
          if (rxp[s].hdr_valid) $display("%0d lrx%0d hdr %h", cycle, s, rxp[s].hdr);
          if (rxp[s].end_valid) $display("%0d lrx%0d end bad %0d", cycle, s, rxp[s].end_bad);
          if (st[s].rx_discard) $display("%0d lrx%0d discard", cycle, s);
          if (txp[s].valid && txp[s].ready && txp[s].sop)
            $display("%0d outq%0d sop %h", cycle, s, txp[s].data);
        end

        // START carries the charge from the cycle it was chosen, and flow control sees the
        // charge while the START is on the wire
        if (fcl[s].charge_valid) begin
          check(tx_ctrl[s] && word_type == CW_START && tx_data[s][35:20] == charge_expect,
                $sformatf("side %0d: START without the sampled charge", s));
        end
        charge_expect = fcl[s].tx_charge;

        if (in_reset) begin
          check(tx_ctrl[s] && tx_data[s] == make_ctrl(CW_IDLE, '0), $sformatf(
                "side %0d: word other than IDLE sent in port reset", s));
          check(
              !rxp[s].hdr_valid && !rxp[s].data_valid && !rxp[s].end_valid &&
                !lc[s].cw_valid && !lc[s].ack_req && !lc[s].nak_req,
              $sformatf("side %0d: receiver output in port reset", s));
        end
        in_reset = cfg.port_rst[s==0?PORT_A : PORT_B];

        if (fcl[s].seq_restart) begin
          restart_pulses[s]++;
          first_start_due[s] = 1'b1;
        end
        if (fcl[s].resume) resume_pulses[s]++;
        if (st[s].rx_pkt) rx_pkt_count[s]++;
        if (st[s].rx_discard) rx_discards[s]++;
        if (lc[s].cw_valid) cw_taken[s]++;
        if (st[s].tx_pkt) tx_pkt_count[s]++;
        if (st[s].tx_replay) replays[s]++;
        if (err_rx[s].ev.valid) err_count[s][0][err_rx[s].ev.code]++;
        if (err_tx[s].ev.valid) err_count[s][1][err_tx[s].ev.code]++;
        if (err_tx[s].ev.valid && err_tx[s].ev.code == ERR_REPLAY_SBE)
          sbe_addr[s].push_back(int'(err_tx[s].ev.addr));
        if (err_tx[s].ev.valid && err_tx[s].ev.code == ERR_REPLAY_DBE) begin
          dbe_addr[s].push_back(int'(err_tx[s].ev.addr));
          replay_dbe_pending[s] = 1'b1;
        end
      end
    end
  end

  // LINK PROCESS: bounces on request and on a retrain request
  initial begin
    link_up_v = '{1'b0, 1'b0};
    restart_v = '{1'b0, 1'b0};
    resume_v  = '{1'b0, 1'b0};
    forever begin
      @(posedge clk);
      restart_v <= '{1'b0, 1'b0};
      resume_v  <= '{1'b0, 1'b0};
      if (unit_rst_n && !use_real_fc &&
          (bounce_req || (link_up_v[0] && (fcl[0].retrain_req || fcl[1].retrain_req)))) begin
        bit restart;
        restart = bounce_req && bounce_restart;
        if (!bounce_req) begin
          retrains++;
          if (lift_on_retrain) blackout = '{1'b0, 1'b0};
          // After a double error in a replay buffer the link comes up without resume
          if (replay_dbe_pending[0] || replay_dbe_pending[1]) restart = 1'b1;
          if (err_tx[0].ev.valid && err_tx[0].ev.code == ERR_REPLAY_DBE) restart = 1'b1;
          if (err_tx[1].ev.valid && err_tx[1].ev.code == ERR_REPLAY_DBE) restart = 1'b1;
        end
        replay_dbe_pending = '{1'b0, 1'b0};
        bouncing = 1'b1;
        link_up_v <= '{1'b0, 1'b0};

        // Packets that may have started before the link went down can be lost at a restart
        if (restart) loss_ok_below = '{next_id[0], next_id[1]};
        if (bounce_req && reset_side >= 0) begin
          cfg.port_rst[reset_side==0?PORT_A : PORT_B] <= 1'b1;
          model_rst[reset_side] <= 1'b1;
          repeat (20) @(posedge clk);
          cfg.port_rst <= '0;
          model_rst <= '{1'b0, 1'b0};
          reset_side = -1;
        end
        repeat (60) @(posedge clk);
        link_up_v <= '{1'b1, 1'b1};
        if (restart) restart_v <= '{1'b1, 1'b1};
        else resume_v <= '{1'b1, 1'b1};
        bounce_req = 1'b0;
        bouncing   = 1'b0;
      end
    end
  end

  // PHY PROCESS, with the ports' own flow control: a retrain request takes both PHYs down
  // for a while, and a sequence restart makes the packets sent before it losable.
  always @(posedge clk) begin
    if (use_real_fc && fcl[0].seq_restart) loss_ok_below[0] = next_id[0];
    if (use_real_fc && fcl[1].seq_restart) loss_ok_below[1] = next_id[1];
  end

  // Words sent with phy_retrain_o high
  int retrain_words[2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      logic idle;
      idle = tx_ctrl[s] && tx_data[s] == make_ctrl(CW_IDLE, '0);
      if (unit_rst_n && phy_retrain[s] === 1'b1 && !idle) begin
        retrain_words[s]++;
        $display("%0d side %0d: word %h, ctrl %0d, with phy_retrain_o high", cycle, s, tx_data[s],
                 tx_ctrl[s]);
      end
    end
  end

  initial begin
    phy_up = '{1'b0, 1'b0};
    phy_retrains = 0;
    forever begin
      @(posedge clk);
      if (unit_rst_n && use_real_fc && (phy_retrain[0] === 1'b1 || phy_retrain[1] === 1'b1)) begin
        phy_retrains++;
        if (lift_on_retrain) blackout = '{1'b0, 1'b0};
        bouncing = 1'b1;
        phy_up <= '{1'b0, 1'b0};
        repeat (60) @(posedge clk);
        phy_up <= '{1'b1, 1'b1};
        while (!(fcl[0].link_up && fcl[1].link_up)) @(posedge clk);
        repeat (2) @(posedge clk);
        bouncing = 1'b0;
      end
    end
  end

  // PHASES
  // A drain that delivers nothing for this long has failed, so it ends early
  localparam int STALL_CYCLES = 50_000;

  task automatic wait_drain(string name, int limit_cycles);
    int start;
    int progress;
    int progress_at;
    start = cycle;
    progress = -1;
    while (cycle - start < limit_cycles) begin
      bit busy;
      busy = 1'b0;
      for (int d = 0; d < 2; d++) begin
        if (packets_left[d] > 0 || !outq_idle[d]) busy = 1'b1;
        if (room_words[d] != REPLAY_WORDS) busy = 1'b1;
        for (int i = 0; i < sent_q[d].size() && !busy; i++) if (!sent_q[d][i].bad) busy = 1'b1;
      end
      if (!busy && !bouncing) break;
      if (delivered[0] + delivered[1] + lost[0] + lost[1] != progress) begin
        progress = delivered[0] + delivered[1] + lost[0] + lost[1];
        progress_at = cycle;
      end else if (cycle - progress_at > STALL_CYCLES) begin
        break;
      end
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      int pending;
      pending = 0;
      foreach (sent_q[d][i]) if (!sent_q[d][i].bad) pending++;
      check(pending == 0, $sformatf("%s: side %0d has %0d packets never delivered", name, d, pending
            ));
      check(room_words[d] == REPLAY_WORDS, $sformatf(
            "%s: side %0d replay buffer not retired (%0d free)", name, d, room_words[d]));
      sent_q[d].delete();
    end
  endtask

  task automatic run_phase(string name, int count, int limit_cycles);
    int nak_before[2];
    int replay_before[2];
    int errors_before;
    for (int d = 0; d < 2; d++) begin
      nak_before[d] = nak_words[d];
      replay_before[d] = replays[d];
      packets_left[d] += count;
    end
    errors_before = total_errors();
    wait_drain(name, limit_cycles);
    if (strict) begin
      for (int d = 0; d < 2; d++) begin
        check(nak_words[d] == nak_before[d], $sformatf("%s: side %0d sent a NAK", name, d));
        check(replays[d] == replay_before[d], $sformatf("%s: side %0d replayed", name, d));
      end
      check(total_errors() == errors_before, $sformatf("%s: error events in a clean run", name));
    end
    report(name);
  endtask

  task automatic report(string name);
    $display(
        "%-10s cycle %7d delivered %0d/%0d, bad %0d/%0d, lost %0d/%0d, NAK %0d/%0d, replays %0d/%0d, refused %0d/%0d, retrains %0d, failed %0d",
        name, cycle, delivered[0], delivered[1], bad_seen[0], bad_seen[1], lost[0], lost[1],
        nak_words[0], nak_words[1], replays[0], replays[1], refused[0], refused[1], retrains,
        failed);

    // Stop at the first failing step, because later steps only pile up more errors
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "link_tb failed");
    end
  endtask

  function automatic int total_errors();
    int sum;
    sum = 0;
    for (int s = 0; s < 2; s++)
    for (int u = 0; u < 2; u++) for (int c = 0; c < 32; c++) sum += err_count[s][u][c];
    return sum;
  endfunction

  task automatic bounce(bit restart);
    // Flow control decides on resume by itself, and after a PHY drop it resumes
    if (use_real_fc) begin
      bouncing = 1'b1;
      phy_up = '{1'b0, 1'b0};
      repeat (60) @(posedge clk);
      phy_up = '{1'b1, 1'b1};
      while (!(fcl[0].link_up && fcl[1].link_up)) @(posedge clk);
      repeat (2) @(posedge clk);
      bouncing = 1'b0;
      return;
    end
    bounce_restart = restart;
    bounce_req = 1'b1;
    @(posedge clk);
    while (bounce_req || bouncing) @(posedge clk);
  endtask

  // DIRECTED TESTS
  // Traffic flows from side A only, and every test starts from a sequence restart, so the
  // packet with index i carries link sequence i and replay words from address 0.
  task automatic directed_start();
    corrupt_den = 0;
    drop_den = 0;
    refuse_pct = 0;
    bad_pct = 0;
    gap_pct = 0;
    xoff_den = 0;
    fixed_len = 0;
    strict = 1'b0;
    clear_faults();
    busy_refuse = '{1'b0, 1'b0};
    refuse_next = '{1'b0, 1'b0};
    refuse_next_busy = '{1'b0, 1'b0};
    bounce(1'b1);
    repeat (100) @(posedge clk);
  endtask

  task automatic wait_taken(int side, int count, int limit_cycles);
    int start;
    start = cycle;
    while (sent_q[side].size() < count && cycle - start < limit_cycles) @(posedge clk);
    while (!outq_idle[side] && cycle - start < limit_cycles) @(posedge clk);
  endtask

  task automatic wait_room(int side, int limit_cycles, string name);
    int start;
    start = cycle;
    while (room_cells[side] != WINDOW && cycle - start < limit_cycles) @(posedge clk);
    check(room_cells[side] == WINDOW, $sformatf(
          "%s: side %0d room %0d cells at rest, window %0d", name, side, room_cells[side], WINDOW));
  endtask

  // Words lost from the header of packet 2 to the START of packet 5
  task automatic test_end_sequence();
    int framing_before;
    int lost_before;
    directed_start();
    fixed_len = 2;
    framing_before = err_count[1][0][ERR_FRAMING];
    lost_before = lost[0];
    burst_from_seq[1] = 2;
    burst_to_seq[1] = 5;
    packets_left[0] = 10;
    wait_drain("end seq", 20_000);
    check(burst_from_seq[1] < 0 && !bursting[1], "end seq: burst was not applied");
    check(err_count[1][0][ERR_FRAMING] > framing_before,
          "end seq: END of packet 5 inside packet 2 was not a framing error");
    check(lost[0] == lost_before, "end seq: packets lost");
  endtask

  // A NAK owed for a received word goes out after the receiver decode (3 cycles) and the
  // transmitter output flop (1), or 16 cycles after the previous NAK if that is later.
  localparam int NAK_DECODE = 4;

  task automatic expect_nak(string name, int arrived, int seq);
    int nak_before;
    int nak_earliest;
    nak_before = nak_words[1];
    nak_earliest = arrived + NAK_DECODE;
    if (last_nak_cycle[1] + CTRL_MIN_GAP > nak_earliest)
      nak_earliest = last_nak_cycle[1] + CTRL_MIN_GAP;

    // The bound is checked on the cycles the monitors took, not on this loop's own timing
    while (nak_words[1] == nak_before && cycle - arrived < 200) @(posedge clk);
    if (nak_words[1] == nak_before) begin
      fail($sformatf("%s: no NAK within 200 cycles of the word, bound %0d", name,
                     nak_earliest - arrived));
    end else begin
      check(last_nak_cycle[1] <= nak_earliest, $sformatf(
            "%s: NAK %0d cycles after the word reached the receiver, bound %0d", name,
            last_nak_cycle[1] - arrived, nak_earliest - arrived));
      check(last_nak_seq[1] == seq, $sformatf(
            "%s: NAK carries %0d, expected sequence %0d", name, last_nak_seq[1], seq));
    end
  endtask

  // The header of the last packet of a burst fails its CRC-16. Its NAK must go out at once,
  // because no later START would reveal the gap and the ACK timeout is far longer.
  task automatic test_header_crc();
    int hdr_crc_before;
    int timeout_before;
    int lost_before;
    int delivered_before;
    int start;
    directed_start();
    fixed_len = 4;
    packets_left[0] = 3;
    wait_drain("header crc 1", 5000);
    hdr_crc_before = err_count[1][0][ERR_HDR_CRC];
    timeout_before = err_count[0][1][ERR_ACK_TIMEOUT];
    lost_before = lost[0];
    delivered_before = delivered[0];
    corrupt_header_seq[1] = 3;
    damaged_arrived[1] = -1;
    packets_left[0] = 1;
    start = cycle;
    while (damaged_arrived[1] < 0 && cycle - start < 2000) @(posedge clk);
    check(damaged_arrived[1] >= 0, "header crc: the header was never corrupted");
    expect_nak("header crc", damaged_arrived[1], 3);
    wait_drain("header crc 2", 5000);
    check(err_count[1][0][ERR_HDR_CRC] - hdr_crc_before == 1,
          "header crc: error not reported once");
    check(err_count[0][1][ERR_ACK_TIMEOUT] == timeout_before,
          "header crc: recovered by the ACK timeout");
    check(lost[0] == lost_before && delivered[0] - delivered_before == 1,
          "header crc: packet not delivered exactly once");
  endtask

  // One word of the last packet of a burst is replaced on the line by a word that is a framing
  // error where it lands. Nothing later on the line reveals the loss, so only the NAK that the
  // error owes can bring the replay before the ACK timeout.
  task automatic test_framing_nak(string name, int index, logic [WORD_W:0] word, bit charge,
                                  bit header_passed);
    int bad_before;
    int framing_before;
    int timeout_before;
    int lost_before;
    int delivered_before;
    int start;
    directed_start();
    fixed_len = 4;
    packets_left[0] = 3;
    wait_drain({name, " 1"}, 5000);
    bad_before = bad_seen[0];
    framing_before = err_count[1][0][ERR_FRAMING];
    timeout_before = err_count[0][1][ERR_ACK_TIMEOUT];
    lost_before = lost[0];
    delivered_before = delivered[0];
    swap_index[1] = index;
    swap_word[1] = word;
    swap_charge[1] = charge;
    damaged_arrived[1] = -1;
    swap_seq[1] = 3;
    packets_left[0] = 1;

    start = cycle;
    while (damaged_arrived[1] < 0 && cycle - start < 2000) @(posedge clk);
    check(damaged_arrived[1] >= 0, $sformatf("%s: the word was never replaced", name));
    expect_nak(name, damaged_arrived[1], 3);
    wait_drain({name, " 2"}, 5000);
    check(err_count[1][0][ERR_FRAMING] - framing_before == 1, $sformatf(
          "%s: %0d framing errors reported, expected one", name,
          err_count[1][0][ERR_FRAMING] - framing_before));
    check(err_count[0][1][ERR_ACK_TIMEOUT] == timeout_before, $sformatf(
          "%s: recovered by the ACK timeout", name));
    check(lost[0] == lost_before && delivered[0] - delivered_before == 1, $sformatf(
          "%s: packet not delivered exactly once", name));

    // A header already passed on is closed with a bad trailer, an earlier error discards it
    check(bad_seen[0] - bad_before == int'(header_passed), $sformatf(
          "%s: %0d packets ended bad, expected %0d", name, bad_seen[0] - bad_before,
          header_passed));
  endtask

  function automatic logic [WORD_W:0] header_of_length(int len);
    logic [63:0] header;
    header[47:0] = {12'($urandom()), 6'(len), 30'($urandom())};
    header[63:48] = ref_crc16_48(header[47:0]);
    return {1'b0, header};
  endfunction

  task automatic test_framing_naks();
    test_framing_nak("length 0", 0, header_of_length(0), 1'b0, 1'b0);
    report("length 0");
    test_framing_nak("length 33", 0, header_of_length(MAX_PLEN + 1), 1'b0, 1'b0);
    report("length 33");
    test_framing_nak("charge hdr", 0, '0, 1'b1, 1'b0);
    report("charge hdr");
    test_framing_nak("charge pay 1", 1, '0, 1'b1, 1'b1);
    report("charge pay 1");
    test_framing_nak("charge pay 2", 2, '0, 1'b1, 1'b1);
    report("charge pay 2");
    test_framing_nak("charge end", -1, '0, 1'b1, 1'b1);
    report("charge end");
  endtask

  // An IDLE inside the last packet of a burst is replaced by a control word of an unknown type
  // with a good CRC-16. It is reported and dropped, and the packet around it goes through with
  // no NAK and no replay.
  task automatic test_unknown_type();
    int type_before;
    int framing_before;
    int nak_before;
    int replay_before;
    int delivered_before;
    int start;
    directed_start();
    fixed_len = 16;
    gap_pct = 50;
    packets_left[0] = 3;
    wait_drain("unknown type 1", 5000);
    type_before = err_count[1][0][ERR_CW_TYPE];
    framing_before = err_count[1][0][ERR_FRAMING];
    nak_before = nak_words[1];
    replay_before = replays[0];
    delivered_before = delivered[0];
    swap_index[1] = -2;
    swap_word[1] = {
      1'b1, make_ctrl(4'($urandom_range(15, CW_CHARGE + 1)), 44'({$urandom(), $urandom()}))
    };
    swap_charge[1] = 1'b0;
    damaged_arrived[1] = -1;
    swap_seq[1] = 3;
    packets_left[0] = 1;
    start = cycle;
    while (damaged_arrived[1] < 0 && cycle - start < 2000) @(posedge clk);
    check(damaged_arrived[1] >= 0, "unknown type: no IDLE inside the packet was replaced");
    wait_drain("unknown type 2", 5000);
    check(err_count[1][0][ERR_CW_TYPE] - type_before == 1, "unknown type: not reported once");
    check(err_count[1][0][ERR_FRAMING] == framing_before, "unknown type: framing error");
    check(nak_words[1] == nak_before && replays[0] == replay_before,
          "unknown type: NAK or replay");
    check(delivered[0] - delivered_before == 1, "unknown type: packet not delivered once");
  endtask

  // The START of packet 2 is dropped, and so is the START of its replay
  task automatic test_charge_writeoff();
    int replay_before;
    int charge_before;
    int lost_before;
    directed_start();
    fixed_len = 32;
    replay_before = replays[0];
    charge_before = charge_words[0];
    lost_before = lost[0];
    drop_start_seq[1] = 2;
    drop_start_left[1] = 2;
    packets_left[0] = 8;
    wait_drain("charge", 30_000);
    check(drop_start_left[1] == 0, "charge: the replayed START was never sent");
    check(replays[0] - replay_before >= 2, $sformatf(
          "charge: %0d replays, expected two at least", replays[0] - replay_before));
    check(charge_words[0] > charge_before, "charge: no CHARGE word sent");
    check(lost[0] == lost_before, "charge: packets lost");
    wait_room(0, 1000, "charge");
  endtask

  // The ACK of the last packet of a burst is dropped
  task automatic test_lost_ack();
    int replay_before;
    int timeout_before;
    int dup_before;
    int retrain_before;
    directed_start();
    fixed_len = 32;
    packets_left[0] = 2;
    wait_drain("lost ack 1", 5000);
    replay_before = replays[0];
    timeout_before = err_count[0][1][ERR_ACK_TIMEOUT];
    dup_before = err_count[1][0][ERR_SEQ_DUP];
    retrain_before = retrains;
    drop_ack_seq[0] = 3;
    drop_ack_left[0] = 1;
    packets_left[0] = 1;
    wait_drain("lost ack 2", 5000);
    repeat (2000) @(posedge clk);
    check(drop_ack_left[0] == 0, "lost ack: the ACK was never sent");
    check(replays[0] - replay_before == 1, $sformatf(
          "lost ack: %0d replays, expected one", replays[0] - replay_before));
    check(err_count[0][1][ERR_ACK_TIMEOUT] - timeout_before == 1, "lost ack: no single timeout");
    check(err_count[1][0][ERR_SEQ_DUP] - dup_before == 1, "lost ack: duplicate not reported once");
    check(retrains == retrain_before, "lost ack: retrain");
    packets_left[0] = 1;
    wait_drain("lost ack 3", 5000);
    wait_room(0, 1000, "lost ack");
  endtask

  // Both directions drop every word until a retrain is requested
  task automatic test_retrain();
    int replay_before;
    int retrain_before;
    int lost_before;
    int start;
    directed_start();
    packets_left[0] = 6;
    wait_taken(0, 2, 2000);
    replay_before = replays[0];
    retrain_before = retrains;
    lost_before = lost[0];
    lift_on_retrain = 1'b1;
    blackout = '{1'b1, 1'b1};
    start = cycle;
    while (retrains == retrain_before && cycle - start < 20_000) @(posedge clk);
    check(retrains == retrain_before + 1, "retrain: no retrain request during the blackout");
    repeat (2) @(posedge clk);
    check(replays[0] - replay_before == int'(cfg.retrain_limit), $sformatf(
          "retrain: requested after %0d replays, limit %0d",
          replays[0] - replay_before,
          cfg.retrain_limit
          ));
    wait_drain("retrain", 20_000);
    check(retrains == retrain_before + 1, "retrain: more than one retrain");
    check(lost[0] == lost_before, "retrain: packets lost across a retrain with resume");
  endtask

  // Three packets of eight words at 0, 9 and 18 are sent into a dead channel, bits of the
  // stored copies are flipped and the ACK timeout replays them
  task automatic test_replay_ecc(bit double_error);
    int sbe_before;
    int dbe_before;
    int retrain_before;
    int lost_before;
    int delivered_before;
    int replay_before;
    int pay_crc_before;
    int start;
    int flipped[3] = '{3, 9, 20};
    string name;
    name = double_error ? "replay DBE" : "replay SBE";
    directed_start();
    fixed_len = 8;
    sbe_before = sbe_addr[0].size();
    dbe_before = dbe_addr[0].size();
    retrain_before = retrains;
    lost_before = lost[0];
    delivered_before = delivered[0];
    blackout[1] = 1'b1;
    packets_left[0] = 3;
    wait_taken(0, 3, 2000);
    repeat (10) @(posedge clk);
    if (double_error) begin
      check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(11, 4) == 0, "flip refused");
      check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(11, 40) == 0, "flip refused");
    end else begin
      // a payload bit, a header bit and a check bit
      check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(flipped[0], 10) == 0, "flip refused");
      check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(flipped[1], 5) == 0, "flip refused");
      check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(flipped[2], 70) == 0, "flip refused");
    end
    blackout[1] = 1'b0;

    if (!double_error) begin
      wait_drain(name, 5000);
      check(lost[0] == lost_before, "replay SBE: packets lost");
      check(dbe_addr[0].size() == dbe_before, "replay SBE: double error reported");
      foreach (sbe_addr[0][i])
      if (i >= sbe_before && !(sbe_addr[0][i] inside {flipped}))
        fail($sformatf("replay SBE: error reported at %0d", sbe_addr[0][i]));
      foreach (flipped[a]) begin
        bit seen;
        seen = 1'b0;
        foreach (sbe_addr[0][i]) if (i >= sbe_before && sbe_addr[0][i] == flipped[a]) seen = 1'b1;
        check(seen, $sformatf("replay SBE: no error reported at %0d", flipped[a]));
      end
    end else begin
      start = cycle;
      while (dbe_addr[0].size() == dbe_before && cycle - start < 5000) @(posedge clk);
      check(dbe_addr[0].size() > dbe_before && dbe_addr[0][$] == 11,
            "replay DBE: not reported at 11");
      replay_before = replays[0];
      pay_crc_before = err_count[1][0][ERR_PAY_CRC];
      start = cycle;
      while (retrains == retrain_before && cycle - start < 5000) @(posedge clk);
      check(retrains == retrain_before + 1, "replay DBE: no retrain request");
      check(cycle - start < 100, $sformatf(
            "replay DBE: retrain requested %0d cycles after the error", cycle - start));
      repeat (2) @(posedge clk);
      check(replays[0] == replay_before, "replay DBE: replayed again before the retrain");
      check(err_count[1][0][ERR_PAY_CRC] == pay_crc_before,
            "replay DBE: the corrupted word went out (payload CRC error at the receiver)");

      // The link restarted without resume and carries traffic
      packets_left[0] = 4;
      wait_drain(name, 10_000);
      // The first packet was replayed whole, but the retrain can still catch its words on the
      // line, so it may be lost as well
      check(lost[0] - lost_before inside {2, 3}, $sformatf(
            "replay DBE: %0d packets lost, expected two or three", lost[0] - lost_before));
      check(delivered[0] - delivered_before + lost[0] - lost_before == 7, $sformatf(
            "replay DBE: %0d delivered and %0d lost of seven",
            delivered[0] - delivered_before,
            lost[0] - lost_before
            ));
    end
  endtask

  // Side B refuses every header for an isolation queue bound for a long time. The NAKs carry
  // the busy bit, side A replays from E each time, and no number of them may lead to a retrain.
  task automatic test_busy_nak();
    int busy_before;
    int retrain_before;
    int asked_before;
    int timeout_before;
    int delivered_before;
    int lost_before;
    directed_start();
    fixed_len = 4;
    busy_before = busy_naks[1];
    retrain_before = retrains;
    asked_before = retrain_asked[0];
    timeout_before = err_count[0][1][ERR_ACK_TIMEOUT];
    delivered_before = delivered[0];
    lost_before = lost[0];
    busy_refuse[1] = 1'b1;
    packets_left[0] = 12;
    repeat (6000) @(posedge clk);
    check(busy_naks[1] - busy_before >= 8 * int'(cfg.retrain_limit), $sformatf(
          "busy NAK: %0d busy NAKs, expected many more than the retrain limit",
          busy_naks[1] - busy_before));
    check(delivered[0] == delivered_before, "busy NAK: a refused packet was delivered");
    busy_refuse[1] = 1'b0;
    wait_drain("busy NAK", 20_000);
    check(retrain_asked[0] == asked_before && retrains == retrain_before,
          "busy NAK: repeated busy NAKs asked for a retrain");
    check(delivered[0] - delivered_before == 12 && lost[0] == lost_before, $sformatf(
          "busy NAK: %0d of 12 packets delivered", delivered[0] - delivered_before));
    check(err_count[0][1][ERR_ACK_TIMEOUT] == timeout_before, "busy NAK: ACK timeout");
  endtask

  // Side B is fenced while the payload of packet 2 is arriving. That packet completes with a
  // good END and advances E, and every later one is refused, counted as a discard and NAKed
  // with E and without the busy bit. Control words are still taken, and after the clear every
  // packet is delivered once.
  task automatic test_fence();
    int accepted_before;
    int refused_before;
    int delivered_before;
    int lost_before;
    int bad_before;
    int nak_before;
    int busy_before;
    int discard_before;
    int cw_before;
    directed_start();
    fixed_len = 16;
    accepted_before = accepted[1];
    delivered_before = delivered[0];
    lost_before = lost[0];
    bad_before = bad_seen[0];
    packets_left[0] = 8;
    while (accepted[1] - accepted_before < 3 && cycle < 1_000_000) @(posedge clk);
    cfg.port_fence[PORT_B] <= 1'b1;
    @(posedge clk);
    refused_before = refused[1];
    nak_before = nak_words[1];
    busy_before = busy_naks[1];
    discard_before = rx_discards[1];
    cw_before = cw_taken[1];
    repeat (300) @(posedge clk);

    check(delivered[0] - delivered_before == 3 && bad_seen[0] == bad_before, $sformatf(
          "fence: %0d delivered and %0d closed bad in the fence, expected packets 0 to 2 and none bad",
          delivered[0] - delivered_before, bad_seen[0] - bad_before));
    check(accepted[1] - accepted_before == 3, $sformatf(
          "fence: %0d headers accepted, expected 3", accepted[1] - accepted_before));
    check(refused[1] > refused_before, "fence: no header refused while fenced");
    check(nak_words[1] > nak_before, "fence: no NAK while fenced");
    check(busy_naks[1] == busy_before, "fence: busy NAK for a fenced refusal");
    check(last_nak_seq[1] == 3, $sformatf("fence: NAK carries %0d, expected 3", last_nak_seq[1]));
    check(rx_discards[1] - discard_before >= refused[1] - refused_before, $sformatf(
          "fence: %0d discards counted for %0d refused headers", rx_discards[1] - discard_before,
          refused[1] - refused_before));
    check(cw_taken[1] > cw_before, "fence: no control word taken while fenced");

    cfg.port_fence[PORT_B] <= 1'b0;
    wait_drain("fence", 50_000);
    check(delivered[0] - delivered_before == 8 && lost[0] == lost_before, $sformatf(
          "fence: %0d of 8 packets delivered, %0d lost", delivered[0] - delivered_before,
          lost[0] - lost_before));
    wait_room(0, 1000, "fence");
  endtask

  // WITH THE PORTS' OWN FLOW CONTROL
  // A chip reset hands the link to the flow control units, which then run the INIT exchange
  // over the channel. Sequences, charges and limits start at 0.
  task automatic real_fc_start();
    int start;
    corrupt_den = 0;
    drop_den = 0;
    refuse_pct = 0;
    bad_pct = 0;
    gap_pct = 0;
    xoff_den = 0;
    fixed_len = 0;
    strict = 1'b0;
    clear_faults();
    busy_refuse = '{1'b0, 1'b0};
    @(negedge clk);
    rst_n = 1'b0;
    use_real_fc = 1'b1;
    phy_up = '{1'b0, 1'b0};
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    phy_up = '{1'b1, 1'b1};
    start = cycle;
    while (!(fcl[0].link_up && fcl[1].link_up) && cycle - start < 2000) @(posedge clk);
    check(fcl[0].link_up && fcl[1].link_up, "flow control: INIT exchange did not bring the link up");
    repeat (200) @(posedge clk);
    check(room_cells[0] == WINDOW && room_cells[1] == WINDOW, $sformatf(
          "flow control: room %0d/%0d after bring-up, window %0d", room_cells[0], room_cells[1],
          WINDOW));
  endtask

  // A double error in side A's replay buffer, with flow control in the loop. The retrain that
  // follows must come up without resume on both sides, with sequences and credits restarted,
  // and nothing may be delivered twice.
  task automatic test_real_fc_dbe();
    int dbe_before;
    int retrain_before;
    int restart_before[2];
    int resume_before[2];
    int lost_before;
    int delivered_before;
    int start;
    real_fc_start();
    fixed_len = 8;
    dbe_before = dbe_addr[0].size();
    retrain_before = phy_retrains;
    restart_before = restart_pulses;
    resume_before = resume_pulses;
    lost_before = lost[0];
    delivered_before = delivered[0];
    blackout[1] = 1'b1;
    packets_left[0] = 3;
    wait_taken(0, 3, 2000);
    repeat (10) @(posedge clk);
    check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(11, 4) == 0, "flip refused");
    check(u_ltx_a.u_rbuf.u_ram.u_fault.pc_ram_flip(11, 40) == 0, "flip refused");
    blackout[1] = 1'b0;

    start = cycle;
    while (phy_retrains == retrain_before && cycle - start < 5000) @(posedge clk);
    check(dbe_addr[0].size() > dbe_before && dbe_addr[0][$] == 11,
          "flow control DBE: not reported at 11");
    check(phy_retrains == retrain_before + 1, "flow control DBE: no retrain");
    start = cycle;
    while (bouncing && cycle - start < 5000) @(posedge clk);
    check(restart_pulses[0] == restart_before[0] + 1 && restart_pulses[1] == restart_before[1] + 1,
          "flow control DBE: the link did not restart its sequences on both sides");
    check(resume_pulses == resume_before, "flow control DBE: the link came up with resume");
    repeat (200) @(posedge clk);
    check(room_cells[0] == WINDOW && room_cells[1] == WINDOW, $sformatf(
          "flow control DBE: room %0d/%0d after the restart, window %0d", room_cells[0],
          room_cells[1], WINDOW));

    packets_left[0] = 4;
    wait_drain("fc DBE", 10_000);
    check(first_start_seq[0] == 0 && first_start_charge[0] == 0, $sformatf(
          "flow control DBE: first START after the restart carries sequence %0d, charge %0d",
          first_start_seq[0], first_start_charge[0]));
    check(lost[0] - lost_before inside {2, 3}, $sformatf(
          "flow control DBE: %0d packets lost, expected two or three", lost[0] - lost_before));
    check(delivered[0] - delivered_before + lost[0] - lost_before == 7, $sformatf(
          "flow control DBE: %0d delivered and %0d lost of seven", delivered[0] - delivered_before,
          lost[0] - lost_before));
    wait_room(0, 1000, "flow control DBE");
  endtask

  // Busy NAKs with flow control in the loop: no retrain and no failed link (fence).
  task automatic test_real_fc_busy();
    int retrain_before;
    int fail_before;
    int busy_before;
    int delivered_before;
    retrain_before = phy_retrains;
    fail_before = err_count[0][2][ERR_RETRAIN_FAIL] + err_count[1][2][ERR_RETRAIN_FAIL];
    busy_before = busy_naks[1];
    delivered_before = delivered[0];
    fixed_len = 4;
    busy_refuse[1] = 1'b1;
    packets_left[0] = 12;
    repeat (6000) @(posedge clk);
    check(busy_naks[1] - busy_before >= 8 * int'(cfg.retrain_limit), $sformatf(
          "flow control busy NAK: only %0d busy NAKs", busy_naks[1] - busy_before));
    busy_refuse[1] = 1'b0;
    wait_drain("fc busy", 20_000);
    check(phy_retrains == retrain_before, "flow control busy NAK: retrain");
    check(err_count[0][2][ERR_RETRAIN_FAIL] + err_count[1][2][ERR_RETRAIN_FAIL] == fail_before,
          "flow control busy NAK: failed link reported");
    check(delivered[0] - delivered_before == 12, $sformatf(
          "flow control busy NAK: %0d of 12 packets delivered", delivered[0] - delivered_before));
  endtask

  // TRANSMITTER ACROSS A RETRAIN OR LINK DROP
  // Side A's words as side B's receiver frames them. A word chosen while the link was down
  // closes the packet on the line, and a data word, END or END_NULL outside a packet is stray.
  bit drop_line_up;  // the word on side A's wire was chosen on a live link
  bit drop_line_open;
  bit drop_charged;  // CHARGE sent since the link came up
  bit drop_started;  // START sent since the link came up
  bit drop_first_charged;  // the first START since the link came up followed a CHARGE
  int drop_stray;
  int drop_starts;

  always @(posedge clk) begin
    logic [3:0] word_type;
    word_type = tx_data[0][47:44];
    if (!rst_n) begin
      drop_line_up   = 1'b0;
      drop_line_open = 1'b0;
      drop_charged   = 1'b0;
      drop_started   = 1'b0;
    end else if (!drop_line_up) begin
      drop_line_open = 1'b0;
      drop_charged   = 1'b0;
      drop_started   = 1'b0;
    end else if (!tx_ctrl[0]) begin
      if (!drop_line_open) drop_stray++;
    end else if (word_type == CW_START) begin
      drop_starts++;
      drop_line_open = 1'b1;
      if (!drop_started) drop_first_charged = drop_charged;
      drop_started = 1'b1;
    end else if (word_type inside {CW_END, CW_END_NULL}) begin
      if (!drop_line_open) drop_stray++;
      drop_line_open = 1'b0;
    end else if (word_type == CW_CHARGE) begin
      drop_charged = 1'b1;
    end
    drop_line_up = rst_n && fcl[0].link_up;
  end

  // One 4-word packet goes into a dead channel, so the ACK timeout replays it until side A asks
  // for a retrain. The blackout ends with the request, and the link comes up with resume.
  // Expected: the request after exactly RETRAIN_LIMIT replays, then exactly one replay, which
  // is delivered, and no further retrain.
  task automatic test_retrain_limit(int limit);
    string name;
    int replay_before;
    int retrain_before;
    int resume_before;
    int lost_before;
    int delivered_before;
    int start;
    name = $sformatf("retrain limit %0d", limit);
    real_fc_start();
    cfg.retrain_limit = 4'(limit);
    fixed_len = 4;
    replay_before = replays[0];
    retrain_before = phy_retrains;
    resume_before = resume_pulses[0];
    lost_before = lost[0];
    delivered_before = delivered[0];
    lift_on_retrain = 1'b1;
    blackout = '{1'b1, 1'b1};
    packets_left[0] = 1;
    start = cycle;
    while (phy_retrains == retrain_before && cycle - start < 20_000) @(posedge clk);
    check(phy_retrains == retrain_before + 1, $sformatf("%s: no retrain request", name));
    repeat (2) @(posedge clk);
    check(replays[0] - replay_before == limit, $sformatf(
          "%s: retrain requested after %0d replays", name, replays[0] - replay_before));
    replay_before = replays[0];
    start = cycle;
    while (bouncing && cycle - start < 5000) @(posedge clk);
    check(resume_pulses[0] == resume_before + 1, $sformatf(
          "%s: the link did not come up with resume", name));
    wait_drain(name, 10_000);
    check(replays[0] - replay_before == 1, $sformatf(
          "%s: %0d replays after the resume, expected one", name, replays[0] - replay_before));
    check(phy_retrains == retrain_before + 1, $sformatf(
          "%s: %0d more retrains after the resume", name, phy_retrains - retrain_before - 1));
    check(delivered[0] - delivered_before == 1 && lost[0] == lost_before, $sformatf(
          "%s: %0d delivered and %0d lost of one", name, delivered[0] - delivered_before,
          lost[0] - lost_before));
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
  endtask

  // The same dead channel, with the replays started by the ACK timeout or by NAKs that side A
  // hears from the tester until it asks for a retrain. Expected: IDLE on side A's tx_data_o in
  // every cycle in which its phy_retrain_o is high, the request after exactly RETRAIN_LIMIT
  // replays, then one replay after the resume that delivers the packet.
  task automatic test_retrain_idle(int limit, bit by_nak);
    string name;
    int replay_before;
    int retrain_before;
    int resume_before;
    int words_before;
    int delivered_before;
    int start;
    string cause;
    cause = by_nak ? "NAK" : "ACK timeout";
    name  = $sformatf("retrain idle, limit %0d, %s", limit, cause);
    real_fc_start();
    cfg.retrain_limit = 4'(limit);
    cfg.ack_timeout = by_nak ? 16'hffff : 16'd400;
    fixed_len = 4;
    replay_before = replays[0];
    retrain_before = phy_retrains;
    resume_before = resume_pulses[0];
    words_before = retrain_words[0];
    delivered_before = delivered[0];
    lift_on_retrain = 1'b1;
    blackout = '{1'b1, 1'b1};
    @(negedge clk);
    packets_left[0] = 1;
    start = cycle;
    while (phy_retrains == retrain_before && cycle - start < 20_000) begin
      if (by_nak && cycle - start >= 100 && (cycle - start) % 50 == 0)
        put_word(0, ctrl_word(CW_NAK, '0));
      @(negedge clk);
    end
    check(phy_retrains == retrain_before + 1, $sformatf("%s: no retrain request", name));
    repeat (2) @(posedge clk);
    check(replays[0] - replay_before == limit, $sformatf(
          "%s: retrain requested after %0d replays", name, replays[0] - replay_before));
    replay_before = replays[0];
    start = cycle;
    while (bouncing && cycle - start < 5000) @(posedge clk);
    check(resume_pulses[0] == resume_before + 1, $sformatf(
          "%s: the link did not come up with resume", name));
    wait_drain(name, 10_000);
    check(replays[0] - replay_before == 1, $sformatf(
          "%s: %0d replays after the resume, expected one", name, replays[0] - replay_before));
    check(delivered[0] - delivered_before == 1, $sformatf(
          "%s: %0d delivered of one", name, delivered[0] - delivered_before));
    check(retrain_words[0] == words_before, $sformatf(
          "%s: %0d words other than IDLE with phy_retrain_o high",
          name,
          retrain_words[0] - words_before
          ));
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    cfg.ack_timeout   = 16'd400;
  endtask

  // A 32-word packet trickles in from the output queue, and its link goes away some cycles
  // after its START went out. The kinds of drop are: 0, both PHYs down and up with resume;
  // 1, side B's PHY alone, so side A sees INIT with reply 0 and comes up with resume; 2, a port
  // reset of side B, so side A sees INIT with resume 0 and reply 0 and comes up without resume.
  // Expected: none of the rest of the packet goes out after the link is back, and with resume
  // the replay starts with CHARGE, exactly once, and delivers the packet.
  typedef enum {
    DROP_PHY,
    DROP_PEER_INIT,
    DROP_PEER_RESET
  } drop_kind_e;

  task automatic cut_packet(drop_kind_e kind, int offset, int down);
    string name;
    int stray_before;
    int framing_before;
    int replay_before;
    int delivered_before;
    int lost_before;
    int restart_before;
    int resume_before;
    int start;
    name = $sformatf("cut %s after %0d for %0d", kind.name(), offset, down);
    stray_before = drop_stray;
    framing_before = err_count[1][0][ERR_FRAMING];
    replay_before = replays[0];
    delivered_before = delivered[0];
    lost_before = lost[0];
    restart_before = restart_pulses[0];
    resume_before = resume_pulses[0];
    fixed_len = MAX_PLEN;
    gap_pct = 90;
    packets_left[0] = 1;
    start = drop_starts;
    while (drop_starts == start && cycle < WATCHDOG) @(posedge clk);
    repeat (offset) @(posedge clk);

    bouncing = 1'b1;
    case (kind)
      DROP_PHY: phy_up = '{1'b0, 1'b0};
      DROP_PEER_INIT: phy_up[1] = 1'b0;
      default: begin
        cfg.port_rst[PORT_B] <= 1'b1;
        model_rst[1] <= 1'b1;
      end
    endcase
    repeat (down) @(posedge clk);
    phy_up = '{1'b1, 1'b1};
    cfg.port_rst <= '0;
    model_rst <= '{1'b0, 1'b0};
    start = cycle;
    @(posedge clk);
    while (!(fcl[0].link_up && fcl[1].link_up) && cycle - start < 2000) @(posedge clk);
    bouncing = 1'b0;
    check(!outq_idle[0], $sformatf("%s: the packet was taken whole before the link came back",
                                   name));
    gap_pct = 0;

    // The cut packet is lost at a restart, and the next delivery retires it
    if (kind == DROP_PEER_RESET) packets_left[0] = 1;
    wait_drain(name, 10_000);

    check(drop_stray == stray_before, $sformatf(
          "%s: %0d words sent outside a packet", name, drop_stray - stray_before));
    check(err_count[1][0][ERR_FRAMING] == framing_before, $sformatf(
          "%s: %0d framing errors at side B", name, err_count[1][0][ERR_FRAMING] - framing_before));
    if (kind == DROP_PEER_RESET) begin
      check(restart_pulses[0] == restart_before + 1, $sformatf(
            "%s: the link did not come up without resume", name));
      check(delivered[0] - delivered_before == 1 && lost[0] - lost_before == 1, $sformatf(
            "%s: %0d delivered and %0d lost, expected the next packet and the cut one", name,
            delivered[0] - delivered_before, lost[0] - lost_before));
    end else begin
      check(resume_pulses[0] == resume_before + 1, $sformatf(
            "%s: the link did not come up with resume", name));
      check(drop_first_charged, $sformatf("%s: the replay did not start with CHARGE", name));
      check(replays[0] - replay_before == 1, $sformatf(
            "%s: %0d replays after the resume, expected one", name, replays[0] - replay_before));
      check(delivered[0] - delivered_before == 1 && lost[0] == lost_before, $sformatf(
            "%s: %0d delivered and %0d lost of one", name, delivered[0] - delivered_before,
            lost[0] - lost_before));
    end
  endtask

  localparam int CUT_OFFSETS[4] = '{1, 7, 18, 30};  // cycles from the START on the wire
  localparam int CUT_DOWNS[4] = '{3, 30, 12, 6};

  task automatic test_cut_packet(drop_kind_e kind);
    real_fc_start();
    foreach (CUT_OFFSETS[i]) begin
      cut_packet(kind, CUT_OFFSETS[i], CUT_DOWNS[i]);
      report($sformatf("cut %0d", i));
    end
  endtask

  // A chip reset of one cycle under traffic, with the ports' own flow control. Both sides come
  // up again without resume, packets sent before the reset may be lost, and none is delivered
  // twice or out of order.
  task automatic test_reset_pulse();
    int restart_before[2];
    int delivered_before[2];
    int start;
    real_fc_start();
    bad_pct = 0;
    gap_pct = 10;
    packets_left = '{400, 400};
    repeat (1500) @(posedge clk);
    check(delivered[0] > 0 && delivered[1] > 0, "reset pulse: no traffic before the reset");
    restart_before = restart_pulses;
    delivered_before = delivered;
    loss_ok_below = '{next_id[0], next_id[1]};
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    start = cycle;
    while (!(fcl[0].link_up && fcl[1].link_up) && cycle - start < 2000) @(posedge clk);
    check(fcl[0].link_up && fcl[1].link_up, "reset pulse: INIT exchange did not bring the link up");
    wait_drain("reset pulse", 200_000);
    for (int s = 0; s < 2; s++) begin
      check(restart_pulses[s] == restart_before[s] + 1, $sformatf(
            "reset pulse: side %0d came up %0d times without resume", s,
            restart_pulses[s] - restart_before[s]));
      check(delivered[s] - delivered_before[s] > 100, $sformatf(
            "reset pulse: side %0d delivered %0d packets after the reset", s,
            delivered[s] - delivered_before[s]));
    end
  endtask

  // The control flag of a header word is flipped on the line. The header carries its own
  // CRC-16 over the same 48 bits as a control word, so the receiver must not take it as one
  // (here an XOFF). Expected: the packet is discarded and NAKed, then delivered once.
  task automatic test_header_flag_flip();
    int delivered_before;
    int lost_before;
    int xoff_before;
    int start;
    directed_start();
    fixed_len = 4;
    header_type_top = CW_XOFF;
    delivered_before = delivered[0];
    lost_before = lost[0];
    xoff_before = fc_seen[1] + failed;
    packets_left[0] = 2;
    wait_drain("flag flip 1", 5000);
    flag_flipped_at[1] = -1;
    flag_flip_armed[1] = 1'b1;
    packets_left[0] = 3;
    start = cycle;
    while (flag_flipped_at[1] < 0 && cycle - start < 2000) @(posedge clk);
    check(flag_flipped_at[1] >= 0, "flag flip: no header was hit");
    wait_drain("flag flip 2", 10_000);
    check(fc_seen[1] + failed == xoff_before, "flag flip: the header was taken as an XOFF");
    check(delivered[0] - delivered_before == 5 && lost[0] == lost_before, $sformatf(
          "flag flip: %0d of 5 packets delivered", delivered[0] - delivered_before));
  endtask

  // RECEIVER FRAMING CASES
  // Packets 0 to 2 go through first, so E is 3 and nothing is owed when the case begins. The
  // word that meets the receiver out of frame is the one marked as damaged on the line.
  typedef struct {
    int packets;    // sent into the fault
    int after_nak;  // sent once the NAK has gone out
    int framing;
    int seq_gap;
    int headers;    // passed to the input queues
    int bad_ends;
    int discards;   // besides the duplicates of a replay
    int delivered;
    bit reused;     // packet 3 is nullified, so the packets after it reuse its sequence
  } rx_case_t;

  localparam int CASE_SEQ = 3;

  // SENDER WIRE DURING A CASE
  // The packets that side A holds for replay when the NAK of the case reaches it are the STARTs
  // sent so far from sequence 3 on, less a packet that ended with END_NULL. The replay after the
  // NAK must resend exactly these, and their STARTs are recorded after the replay's CHARGE.
  bit case_watch;
  int case_nak_at;
  int case_held[$];  // sequences held for replay, up to the NAK
  int case_replay_set[$];  // the same, when the NAK was on rx_data_i of side A
  int case_late_starts;  // STARTs after the NAK and before the replay's CHARGE
  bit case_charged;
  int case_resent[$];

  always @(posedge clk) begin
    if (case_watch && fcl[0].link_up) begin
      int seq;
      seq = int'(tx_data[0][BODY_SEQ_LSB+:LSEQ_W]);
      if (tx_ctrl[0] && tx_data[0][47:44] == CW_START) begin
        if (case_charged) case_resent.push_back(seq);
        else if (case_nak_at >= 0) case_late_starts++;
        else if (seq >= CASE_SEQ) case_held.push_back(seq);
      end
      if (tx_ctrl[0] && tx_data[0][47:44] == CW_END_NULL && case_nak_at < 0 &&
          case_held.size() > 0)
        void'(case_held.pop_back());
      if (tx_ctrl[0] && tx_data[0][47:44] == CW_CHARGE && case_nak_at >= 0) case_charged = 1'b1;

      // A START on the wire in the same cycle was chosen before the NAK could be seen
      if (case_nak_at < 0 && rx_valid[0] && rx_ctrl[0] && rx_data[0][47:44] == CW_NAK &&
          int'(rx_data[0][BODY_SEQ_LSB+:LSEQ_W]) == CASE_SEQ) begin
        case_nak_at = cycle;
        case_replay_set = case_held;
      end
    end
  end

  task automatic framing_prologue(string name);
    directed_start();
    fixed_len = 4;
    packets_left[0] = 3;
    wait_drain({name, " 1"}, 5000);
  endtask

  function automatic int lrx_events(int side);
    int sum;
    sum = 0;
    for (int c = 0; c < 32; c++) sum += err_count[side][0][c];
    return sum;
  endfunction

  task automatic framing_case(string name, rx_case_t want);
    int framing_before;
    int gap_before;
    int dup_before;
    int events_before;
    int nak_before;
    int busy_before;
    int accepted_before;
    int bad_before;
    int discards_before;
    int replays_before;
    int timeout_before;
    int nak_rx_before;
    int delivered_before;
    int lost_before;
    int framing;
    int gaps;
    int dups;
    int events;
    int naks;
    int busy;
    int headers;
    int bad_ends;
    int discards;
    int resends;
    int nak_rx;
    int received;
    int held;
    int want_dups;
    int want_discards;
    int want_replays;
    int start;
    framing_before = err_count[1][0][ERR_FRAMING];
    gap_before = err_count[1][0][ERR_SEQ_GAP];
    dup_before = err_count[1][0][ERR_SEQ_DUP];
    events_before = lrx_events(1);
    nak_before = nak_words[1];
    busy_before = busy_naks[1];
    accepted_before = accepted[1];
    bad_before = bad_seen[0];
    discards_before = rx_discards[1];
    replays_before = replays[0];
    timeout_before = err_count[0][1][ERR_ACK_TIMEOUT];
    nak_rx_before = err_count[0][1][ERR_NAK_RX];
    delivered_before = delivered[0];
    lost_before = lost[0];
    case_nak_at = -1;
    case_held.delete();
    case_replay_set.delete();
    case_late_starts = 0;
    case_charged = 1'b0;
    case_resent.delete();
    case_watch = 1'b1;
    check(!lc[1].nak_req && !lc[1].ack_req, $sformatf("%s: ACK or NAK owed before the case", name));
    damaged_arrived[1] = -1;
    ack_watch[1] = 1'b1;
    first_ack_seq[1] = -1;
    packets_left[0] = want.packets;

    start = cycle;
    while (damaged_arrived[1] < 0 && cycle - start < 2000) @(posedge clk);
    check(damaged_arrived[1] >= 0, $sformatf("%s: the fault never reached the receiver", name));
    expect_nak(name, damaged_arrived[1], CASE_SEQ);
    packets_left[0] += want.after_nak;
    wait_drain({name, " 2"}, 5000);
    case_watch = 1'b0;

    framing = err_count[1][0][ERR_FRAMING] - framing_before;
    gaps = err_count[1][0][ERR_SEQ_GAP] - gap_before;
    dups = err_count[1][0][ERR_SEQ_DUP] - dup_before;
    events = lrx_events(1) - events_before;
    naks = nak_words[1] - nak_before;
    busy = busy_naks[1] - busy_before;
    headers = accepted[1] - accepted_before;
    bad_ends = bad_seen[0] - bad_before;
    discards = rx_discards[1] - discards_before;
    resends = replays[0] - replays_before;
    nak_rx = err_count[0][1][ERR_NAK_RX] - nak_rx_before;
    received = delivered[0] - delivered_before;

    // EXPECTED REPLAY
    // The NAK carries 3 and asks for every held packet again, in one replay. After an END_NULL
    // the held packets reused sequence 3 and on and are delivered before their copies arrive,
    // so each copy is a duplicate.
    held = case_replay_set.size();
    want_replays = (held > 0) ? 1 : 0;
    want_dups = want.reused ? held : 0;
    want_discards = want.discards + want_dups;
    check(case_nak_at >= 0, $sformatf("%s: the NAK never reached side A", name));
    for (int i = 0; i < held; i++)
    check(case_replay_set[i] == CASE_SEQ + i, $sformatf(
          "%s: side A held sequence %0d at place %0d of its replay", name, case_replay_set[i], i));
    if (want.reused)
      check(held > 0 && held <= want.after_nak, $sformatf(
            "%s: side A held %0d packets under reused sequences when the NAK came, the case needs 1 to %0d",
            name, held, want.after_nak));
    else
      check(held == want.packets, $sformatf(
            "%s: side A held %0d packets when the NAK came, expected %0d", name, held, want.packets
            ));

    // The cycle in which the transmitter takes the NAK is not fixed, so a new START close
    // behind it would leave the replay set open. The stimulus keeps them apart.
    check(case_late_starts == 0, $sformatf(
          "%s: %0d STARTs between the NAK and the replay", name, case_late_starts));
    check(case_charged == (held > 0), $sformatf(
          "%s: CHARGE after the NAK %0d, expected %0d", name, case_charged, held > 0));
    check(case_resent == case_replay_set, $sformatf(
          "%s: replay resent %p, expected %p", name, case_resent, case_replay_set));

    // Error events and counters of the receiver
    check(framing == want.framing, $sformatf(
          "%s: %0d framing errors, expected %0d", name, framing, want.framing));
    check(gaps == want.seq_gap, $sformatf(
          "%s: %0d SEQ_GAP events, expected %0d", name, gaps, want.seq_gap));
    check(dups == want_dups, $sformatf(
          "%s: %0d SEQ_DUP events, expected %0d", name, dups, want_dups));
    check(events == want.framing + want.seq_gap + want_dups, $sformatf(
          "%s: %0d receiver events in all, expected %0d", name, events,
          want.framing + want.seq_gap + want_dups));
    check(discards == want_discards, $sformatf(
          "%s: %0d discards counted, expected %0d", name, discards, want_discards));

    // Link words sent back
    check(naks == 1 && busy == 0, $sformatf(
          "%s: %0d NAKs (%0d busy), expected one without the busy bit", name, naks, busy));
    check(first_ack_seq[1] > CASE_SEQ, $sformatf(
          "%s: first ACK after the fault carries %0d, expected the E of a delivered packet", name,
          first_ack_seq[1]));
    check(resends == want_replays, $sformatf(
          "%s: %0d replays, expected %0d", name, resends, want_replays));
    check(nak_rx == 1, $sformatf("%s: side A took %0d NAKs, expected one", name, nak_rx));
    check(err_count[0][1][ERR_ACK_TIMEOUT] == timeout_before, $sformatf(
          "%s: recovered by the ACK timeout", name));

    // What reached the input queues
    check(headers == want.headers, $sformatf(
          "%s: %0d headers passed on, expected %0d", name, headers, want.headers));
    check(bad_ends == want.bad_ends, $sformatf(
          "%s: %0d packets closed bad, expected %0d", name, bad_ends, want.bad_ends));
    check(received == want.delivered && lost[0] == lost_before, $sformatf(
          "%s: %0d packets delivered and %0d lost, expected %0d delivered", name, received,
          lost[0] - lost_before, want.delivered));
  endtask

  // Eight more packets must pass with no error, NAK or replay
  task automatic clean_after(string name);
    int events_before;
    int nak_before;
    int replays_before;
    int delivered_before;
    int lost_before;
    int events;
    int naks;
    int resends;
    events_before = lrx_events(1);
    nak_before = nak_words[1];
    replays_before = replays[0];
    delivered_before = delivered[0];
    lost_before = lost[0];
    packets_left[0] = 8;
    wait_drain({name, " after"}, 5000);
    events = lrx_events(1) - events_before;
    naks = nak_words[1] - nak_before;
    resends = replays[0] - replays_before;
    check(events == 0 && naks == 0 && resends == 0, $sformatf(
          "%s: traffic after the case saw %0d errors, %0d NAKs and %0d replays", name, events,
          naks, resends));
    check(delivered[0] - delivered_before == 8 && lost[0] == lost_before, $sformatf(
          "%s: %0d of 8 packets delivered after the case", name, delivered[0] - delivered_before));
    wait_room(0, 1000, name);
  endtask

  // Header, payload and END of packet 3 are cut, so START 4 arrives while the receiver waits
  // for the header. Packet 3 never reached the input queues, and both STARTs are discards.
  task automatic test_start_in_header();
    rx_case_t want;
    framing_prologue("start in header");
    cut_seq[1] = CASE_SEQ;
    cut_start[1] = 1'b0;
    cut_to_end[1] = 1'b0;
    want = '{packets: 2, after_nak: 0, framing: 1, seq_gap: 0, headers: 2, bad_ends: 0,
             discards: 2, delivered: 2, reused: 1'b0};
    framing_case("start in header", want);
    clean_after("start in header");
  endtask

  // Packet 3 is cut whole, so START 4 is ahead and arrives with no packet open and nothing owed
  task automatic test_start_ahead();
    rx_case_t want;
    framing_prologue("start ahead");
    cut_seq[1] = CASE_SEQ;
    cut_start[1] = 1'b1;
    cut_to_end[1] = 1'b0;
    want = '{packets: 2, after_nak: 0, framing: 0, seq_gap: 1, headers: 2, bad_ends: 0,
             discards: 1, delivered: 2, reused: 1'b0};
    framing_case("start ahead", want);
    clean_after("start ahead");
  endtask

  // The END of packet 3 is replaced by a START of sequence 2, as a replay after a lost END and
  // a lost ACK would send it. Packet 3 has been passed on and is closed bad.
  task automatic test_start_dup_open();
    rx_case_t want;
    framing_prologue("dup start");
    swap_index[1] = -1;
    swap_word[1] = '0;
    swap_charge[1] = 1'b0;
    swap_start_seq[1] = CASE_SEQ - 1;
    swap_seq[1] = CASE_SEQ;
    want = '{packets: 1, after_nak: 0, framing: 1, seq_gap: 0, headers: 2, bad_ends: 1,
             discards: 1, delivered: 1, reused: 1'b0};
    framing_case("dup start", want);
    clean_after("dup start");
  endtask

  // START, header and payload of packet 3 are cut, so its END or END_NULL arrives with no
  // packet open. A nullified packet leaves the replay buffer and the next packets reuse
  // sequence 3. They are sent once the NAK has left, so they start before the NAK reaches the
  // sender, which then resends them, and the receiver skips the copies as duplicates.
  task automatic test_end_outside(bit nullified);
    rx_case_t want;
    string name;
    name = nullified ? "end_null outside" : "end outside";
    framing_prologue(name);
    if (nullified) bad_id = next_id[0];
    cut_seq[1] = CASE_SEQ;
    cut_start[1] = 1'b1;
    cut_to_end[1] = 1'b1;
    if (nullified)
      want = '{packets: 1, after_nak: 2, framing: 1, seq_gap: 0, headers: 2, bad_ends: 0,
               discards: 0, delivered: 2, reused: 1'b1};
    else
      want = '{packets: 1, after_nak: 0, framing: 1, seq_gap: 0, headers: 1, bad_ends: 0,
               discards: 0, delivered: 1, reused: 1'b0};
    framing_case(name, want);
    clean_after(name);
  endtask

  // START of packet 3 passes, its header and payload are cut, so its END or END_NULL arrives
  // while the receiver waits for the header. That START is a discard, and the duplicates of
  // the replay after an END_NULL are counted on top.
  task automatic test_end_in_header(bit nullified);
    rx_case_t want;
    string name;
    name = nullified ? "end_null in header" : "end in header";
    framing_prologue(name);
    if (nullified) bad_id = next_id[0];
    cut_seq[1] = CASE_SEQ;
    cut_start[1] = 1'b0;
    cut_to_end[1] = 1'b1;
    if (nullified)
      want = '{packets: 1, after_nak: 2, framing: 1, seq_gap: 0, headers: 2, bad_ends: 0,
               discards: 1, delivered: 2, reused: 1'b1};
    else
      want = '{packets: 1, after_nak: 0, framing: 1, seq_gap: 0, headers: 1, bad_ends: 0,
               discards: 1, delivered: 1, reused: 1'b0};
    framing_case(name, want);
    clean_after(name);
  endtask

  // RECEIVER DISCARDING AND LINK STATE CASES
  // Words are put on rx_data_i of one side directly, in the last stage of its channel, at the
  // falling edge. A word put there in cycle c is on rx_data_i in cycle c, and phy_link_up_i set
  // in the same half cycle is sampled at the same edge.
  int inject_charge;  // charge of the next injected START, kept ahead of the received count
  bit nak_log_on;
  int nak_log_cycle[$];  // NAKs on tx_data_o of side B
  int nak_log_seq[$];
  int nak_log_busy[$];
  int ack_log_cycle[$];  // ACKs on tx_data_o of side B
  int ack_log_seq[$];

  always @(posedge clk) begin
    if (nak_log_on && tx_ctrl[1] && tx_data[1][47:44] == CW_NAK) begin
      nak_log_cycle.push_back(cycle);
      nak_log_seq.push_back(int'(tx_data[1][BODY_SEQ_LSB+:LSEQ_W]));
      nak_log_busy.push_back(int'(tx_data[1][BODY_BUSY_BIT]));
    end
    if (nak_log_on && tx_ctrl[1] && tx_data[1][47:44] == CW_ACK) begin
      ack_log_cycle.push_back(cycle);
      ack_log_seq.push_back(int'(tx_data[1][BODY_SEQ_LSB+:LSEQ_W]));
    end
  end

  task automatic clear_logs();
    nak_log_cycle.delete();
    nak_log_seq.delete();
    nak_log_busy.delete();
    ack_log_cycle.delete();
    ack_log_seq.delete();
  endtask

  task automatic put_word(int side, logic [WORD_W:0] word);
    if (side == 0) begin
      g_side[0].line_data[LATENCY-1]  <= word[WORD_W-1:0];
      g_side[0].line_ctrl[LATENCY-1]  <= word[WORD_W];
      g_side[0].line_valid[LATENCY-1] <= 1'b1;
    end else begin
      g_side[1].line_data[LATENCY-1]  <= word[WORD_W-1:0];
      g_side[1].line_ctrl[LATENCY-1]  <= word[WORD_W];
      g_side[1].line_valid[LATENCY-1] <= 1'b1;
    end
  endtask

  // Returns the cycle in which the word is on rx_data_i
  task automatic send_word(int side, logic [WORD_W:0] word, output int at);
    @(negedge clk);
    put_word(side, word);
    at = cycle;
  endtask

  function automatic logic [WORD_W:0] ctrl_word(logic [3:0] kind, logic [CW_BODY_W-1:0] body);
    return {1'b1, make_ctrl(kind, body)};
  endfunction

  function automatic logic [WORD_W:0] start_word(int seq);
    logic [CW_BODY_W-1:0] body;
    body = (CW_BODY_W'(seq) << BODY_SEQ_LSB) | (CW_BODY_W'(inject_charge) << BODY_CHARGE_LSB);
    inject_charge += 8;
    return ctrl_word(CW_START, body);
  endfunction

  function automatic logic [WORD_W:0] end_word(logic [3:0] kind, int seq, logic [31:0] crc);
    return ctrl_word(kind, (CW_BODY_W'(seq) << BODY_SEQ_LSB) | CW_BODY_W'(crc));
  endfunction

  function automatic logic [WORD_W:0] data_word();
    return {1'b0, $urandom(), $urandom()};
  endfunction

  function automatic logic [WORD_W:0] bad_crc_word();
    logic [WORD_W:0] word;
    word = ctrl_word(CW_ACK, '0);
    word[50] ^= 1'b1;
    return word;
  endfunction

  function automatic logic [WORD_W:0] init_word(bit reply, bit resume);
    return ctrl_word(
        CW_INIT, (CW_BODY_W'(reply) << BODY_REPLY_BIT) | (CW_BODY_W'(resume) << BODY_RESUME_BIT));
  endfunction

  // Side B's receiver with E = 0 and side A sending no packets
  task automatic receiver_start();
    directed_start();
    inject_charge = 0;
    clear_logs();
    nak_log_on = 1'b1;
  endtask

  task automatic check_naks(string name, int want, int first_bound, int seq);
    check(nak_log_cycle.size() == want, $sformatf(
          "%s: %0d NAKs, expected %0d", name, nak_log_cycle.size(), want));
    if (nak_log_cycle.size() > 0) begin
      check(nak_log_cycle[0] <= first_bound, $sformatf(
            "%s: first NAK at %0d, bound %0d", name, nak_log_cycle[0], first_bound));
      foreach (nak_log_seq[i])
      check(nak_log_seq[i] == seq, $sformatf(
            "%s: NAK carries %0d, expected %0d", name, nak_log_seq[i], seq));
    end
  endtask

  // START 0 and a second START 0 in place of the header. The second is a framing error and
  // opens the packet again, and its NAK must still go within 4 cycles.
  task automatic test_nak_start_twice();
    int at;
    int framing_before;
    receiver_start();
    framing_before = err_count[1][0][ERR_FRAMING];
    send_word(1, start_word(0), at);
    send_word(1, start_word(0), at);
    repeat (100) @(posedge clk);
    check_naks("start twice", 1, at + NAK_DECODE, 0);
    check(err_count[1][0][ERR_FRAMING] - framing_before == 1, "start twice: framing not reported");
  endtask

  // Packet 0 is nullified and its END_NULL lost, so the START 0 of the next packet arrives
  // inside it. That START closes the packet bad, owes a NAK and opens the next one.
  task automatic test_nak_lost_null();
    int at;
    int bad_before;
    int framing_before;
    int events_before;
    receiver_start();
    bad_before = bad_seen[0];
    framing_before = err_count[1][0][ERR_FRAMING];
    events_before = lrx_events(1);
    send_word(1, start_word(0), at);
    send_word(1, header_of_length(1), at);
    send_word(1, data_word(), at);
    repeat (3) @(posedge clk);
    send_word(1, start_word(0), at);
    repeat (100) @(posedge clk);
    check_naks("lost END_NULL", 1, at + NAK_DECODE, 0);
    check(err_count[1][0][ERR_FRAMING] - framing_before == 1 && lrx_events(1) - events_before == 1,
          $sformatf(
          "lost END_NULL: %0d receiver events, expected one", lrx_events(1) - events_before));
    check(bad_seen[0] - bad_before == 1, "lost END_NULL: packet not closed bad");
  endtask

  // A header CRC error owes a NAK. Within its gap, START 0, a header of length 2 and an END owe
  // a second NAK, which waits for the gap while START 0 opens the packet again.
  task automatic test_nak_gap_start();
    int hdr_at;
    int end_at;
    int at;
    logic [WORD_W:0] header;
    receiver_start();
    header = header_of_length(2);
    header[40] ^= 1'b1;
    send_word(1, start_word(0), at);
    send_word(1, header, hdr_at);
    send_word(1, start_word(0), at);
    send_word(1, header_of_length(2), at);
    send_word(1, end_word(CW_END, 0, '0), end_at);
    send_word(1, start_word(0), at);
    repeat (100) @(posedge clk);
    check_naks("NAK in gap", 2, hdr_at + NAK_DECODE, 0);
    if (nak_log_cycle.size() == 2) begin
      int bound;
      bound = end_at + NAK_DECODE;
      if (nak_log_cycle[0] + CTRL_MIN_GAP > bound) bound = nak_log_cycle[0] + CTRL_MIN_GAP;
      check(nak_log_cycle[1] <= bound, $sformatf(
            "NAK in gap: second NAK at %0d, bound %0d", nak_log_cycle[1], bound));
    end
  endtask

  // NAK CHOSEN AS E MOVES
  // Good packets put on rx_data_i of side B enter the scoreboard of side A, so the sink checks
  // them. A word is put in a given cycle, so consecutive calls fill consecutive cycles.
  task automatic put_at(logic [WORD_W:0] word, int at);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
    check(cycle == at, $sformatf("word meant for cycle %0d put in cycle %0d", at, cycle));
    put_word(1, word);
  endtask

  function automatic packet expect_packet(int len);
    packet made;
    made = new(next_id[0], len, 1'b0);
    next_id[0]++;
    sent_q[0].push_back(made);
    return made;
  endfunction

  task automatic put_packet(int seq, packet made, int start_at, output int end_at);
    put_at(start_word(seq), start_at);
    put_at({1'b0, made.hdr}, start_at + 1);
    foreach (made.payload[i]) put_at({1'b0, made.payload[i]}, start_at + 2 + i);
    end_at = start_at + 2 + made.len();
    put_at(end_word(CW_END, seq, made.crc), end_at);
  endtask

  // The partner's replay of a packet that was taken, behind CHARGE
  task automatic put_replay(int seq, packet made, int charge, int charge_at, output int start_at);
    int end_at;
    put_at(ctrl_word(CW_CHARGE, CW_BODY_W'(charge) << BODY_CHARGE_LSB), charge_at);
    start_at = charge_at + 1;
    put_packet(seq, made, start_at, end_at);
  endtask

  // Latest cycle on tx_data_o of side B for an ACK owed by a word on rx_data_i in cycle at
  function automatic int ack_bound(int at);
    int bound;
    bound = at + NAK_DECODE;
    foreach (ack_log_cycle[i])
    if (ack_log_cycle[i] < at + NAK_DECODE && ack_log_cycle[i] + CTRL_MIN_GAP > bound)
      bound = ack_log_cycle[i] + CTRL_MIN_GAP;
    foreach (nak_log_cycle[i])
    if (nak_log_cycle[i] == bound - 1 || nak_log_cycle[i] == bound) return bound + 1;
    return bound;
  endfunction

  // The ACK owed by a word in cycle at goes out carrying seq within its bound, or as an owed
  // NAK carrying seq by nak_limit. A word chosen in the cycle the reason is decoded serves it.
  task automatic check_ack_owed(string name, int at, int seq, int nak_limit);
    bit served;
    int bound;
    served = 1'b0;
    bound  = ack_bound(at);
    foreach (ack_log_cycle[i])
      if (ack_log_cycle[i] >= at + 3 && ack_log_cycle[i] <= bound && ack_log_seq[i] == seq)
        served = 1'b1;
    foreach (nak_log_cycle[i])
      if (nak_log_cycle[i] >= at + 3 && nak_log_cycle[i] <= nak_limit && nak_log_seq[i] == seq)
        served = 1'b1;
    check(served, $sformatf(
          "%s: no ACK or owed NAK carrying %0d for the word at %0d by %0d (ACKs %p at %p)",
          name,
          seq,
          at,
          bound,
          ack_log_seq,
          ack_log_cycle
          ));
  endtask

  // With E at 4: START 4 and END 4 (FRAMING, NAK 4), seven idle cycles, START 4 and END 4
  // (FRAMING, the NAK waits for its gap), one idle cycle, then packet 4 with four payload words,
  // whose good END moves E in the cycle in which the second NAK is chosen. The partner then
  // replays packet 4 behind CHARGE, and the duplicate owes ACK 5 again.
  task automatic test_nak_e_moves();
    int at;
    int base;
    int good_end;
    int dup_start;
    int charge;
    int framing_before;
    int dup_before;
    int nak_bound;
    packet good;
    receiver_start();
    for (int seq = 0; seq < 4; seq++) begin
      good = expect_packet(2);
      put_packet(seq, good, cycle + 2, at);
    end
    repeat (60) @(posedge clk);
    check(delivered[0] == 4 && !lc[1].nak_req && !lc[1].ack_req,
          "E moves: packets 0 to 3 not taken cleanly");
    clear_logs();
    framing_before = err_count[1][0][ERR_FRAMING];
    dup_before = err_count[1][0][ERR_SEQ_DUP];

    base = cycle + 2;
    put_at(start_word(4), base);
    put_at(end_word(CW_END, 4, '0), base + 1);
    put_at(start_word(4), base + 9);
    put_at(end_word(CW_END, 4, '0), base + 10);
    good   = expect_packet(4);
    charge = inject_charge;
    put_packet(4, good, base + 12, good_end);
    put_replay(4, good, charge, base + 25, dup_start);
    repeat (100) @(posedge clk);

    check(nak_log_cycle.size() == 2, $sformatf(
          "E moves: NAKs %p at %p, expected two", nak_log_seq, nak_log_cycle));
    if (nak_log_cycle.size() >= 2) begin
      check(nak_log_cycle[0] <= base + 1 + NAK_DECODE && nak_log_seq[0] == 4, $sformatf(
            "E moves: first NAK carries %0d at %0d", nak_log_seq[0], nak_log_cycle[0]));
      nak_bound = base + 10 + NAK_DECODE;
      if (nak_log_cycle[0] + CTRL_MIN_GAP > nak_bound) nak_bound = nak_log_cycle[0] + CTRL_MIN_GAP;
      check(nak_log_cycle[1] <= nak_bound, $sformatf(
            "E moves: second NAK at %0d, bound %0d", nak_log_cycle[1], nak_bound));
      check(nak_log_seq[1] == (nak_log_cycle[1] >= good_end + NAK_DECODE ? 5 : 4), $sformatf(
            "E moves: second NAK at %0d carries %0d, good END at %0d",
            nak_log_cycle[1],
            nak_log_seq[1],
            good_end
            ));
      check_ack_owed("E moves, good END", good_end, 5, nak_log_cycle[1]);
      check_ack_owed("E moves, duplicate", dup_start, 5, nak_log_cycle[1]);
    end
    check(
        err_count[1][0][ERR_FRAMING] - framing_before == 2 &&
              err_count[1][0][ERR_SEQ_DUP] - dup_before == 1,
        "E moves: expected two FRAMING and one SEQ_DUP");
    check(delivered[0] == 5 && sent_q[0].size() == 0, $sformatf(
          "E moves: %0d packets delivered, expected 5", delivered[0]));
    check(!lc[1].nak_req && !lc[1].ack_req, "E moves: ACK or NAK still owed at the end");
  endtask

  // Two receiver errors, the second after the first NAK went out, so its NAK waits for the
  // 16-cycle gap. A good packet follows, timed so that its END moves E from 3 cycles before
  // the cycle in which that NAK is chosen to 1 cycle after it. Half the trials end with a
  // replay of the good packet, a duplicate.
  typedef enum {
    PAIR_HDR_CRC,
    PAIR_LEN_0,
    PAIR_END_IN_HDR,
    PAIR_PAY_CRC,
    PAIR_REFUSED,
    PAIR_START_AHEAD
  } pair_error_e;

  function automatic int error_words(pair_error_e kind);
    return kind == PAIR_START_AHEAD ? 1 : kind inside {PAIR_PAY_CRC, PAIR_REFUSED} ? 4 : 2;
  endfunction

  // Returns the cycle of the word that owes the NAK
  task automatic put_error(pair_error_e kind, int seq, int from, bit busy, output int cause_at);
    logic [WORD_W:0] header;
    logic [WORD_W:0] payload;
    logic [63:0] words[$];
    if (kind == PAIR_START_AHEAD) begin
      put_at(start_word((seq + $urandom_range(127, 1)) % 256), from);
      cause_at = from;
    end else if (kind inside {PAIR_PAY_CRC, PAIR_REFUSED}) begin
      payload = data_word();
      words   = '{payload[63:0]};
      if (kind == PAIR_REFUSED) begin
        refuse_next[1] = 1'b1;
        refuse_next_busy[1] = busy;
      end
      put_at(start_word(seq), from);
      put_at(header_of_length(1), from + 1);
      put_at(payload, from + 2);
      put_at(end_word(CW_END, seq, ref_crc32_words(words) ^ 32'h1), from + 3);
      cause_at = kind == PAIR_PAY_CRC ? from + 3 : from + 1;
    end else begin
      header = header_of_length(kind == PAIR_LEN_0 ? 0 : $urandom_range(4, 1));
      if (kind == PAIR_HDR_CRC) header[40] ^= 1'b1;
      put_at(start_word(seq), from);
      put_at(kind == PAIR_END_IN_HDR ? end_word(CW_END, seq, '0) : header, from + 1);
      cause_at = from + 1;
    end
  endtask

  task automatic nak_pair_trial(int trial, int seq);
    pair_error_e first;
    pair_error_e second;
    bit first_busy;
    bit second_busy;
    bit replay;
    int offset;
    int from;
    int first_at;
    int second_at;
    int good_at;
    int good_end;
    int dup_start;
    int charge;
    int len_max;
    int len;
    int nak_bound;
    int next_seq;
    string name;
    packet good;
    first = pair_error_e'($urandom_range(5, 0));
    second = pair_error_e'($urandom_range(4, 0));
    first_busy = $urandom_range(1, 0);
    second_busy = $urandom_range(1, 0);
    replay = $urandom_range(1, 0);
    offset = int'($urandom_range(4, 0)) - 3;
    next_seq = (seq + 1) % 256;
    name = $sformatf("trial %0d (%s, %s, offset %0d)", trial, first.name(), second.name(), offset);
    clear_logs();

    // FIRST ERROR AND ITS NAK
    put_error(first, seq, cycle + 2, first_busy, first_at);
    while (nak_log_cycle.size() == 0 && cycle < first_at + 100) @(negedge clk);
    if (nak_log_cycle.size() == 0) begin
      fail($sformatf("%s: no NAK for the first error", name));
      return;
    end
    if (first != PAIR_REFUSED)
      check(nak_log_cycle[0] <= first_at + NAK_DECODE, $sformatf(
            "%s: first NAK at %0d, word at %0d", name, nak_log_cycle[0], first_at));
    check(nak_log_seq[0] == seq && nak_log_busy[0] == (first == PAIR_REFUSED && first_busy),
          $sformatf("%s: first NAK carries %0d busy %0d", name, nak_log_seq[0], nak_log_busy[0]));

    // SECOND ERROR AND THE GOOD PACKET
    // The second NAK is chosen in the cycle before nak_log_cycle[0] + 16
    good_end = nak_log_cycle[0] + CTRL_MIN_GAP - 3 + offset;
    from = cycle + 1;
    len_max = good_end - 2 - from - error_words(second);
    if (len_max > 8) len_max = 8;
    if (len_max < 1) begin
      fail($sformatf("%s: no room for the good packet", name));
      return;
    end
    len = $urandom_range(len_max, 1);
    from += $urandom_range(len_max - len, 0);
    put_error(second, seq, from, second_busy, second_at);
    good = expect_packet(len);
    charge = inject_charge;
    good_at = good_end - 2 - len;
    put_packet(seq, good, good_at, good_end);
    dup_start = -1;
    if (replay) put_replay(seq, good, charge, good_end + $urandom_range(12, 1), dup_start);
    repeat (80) @(posedge clk);

    // NAKS OWED BY THE TWO ERRORS
    check(nak_log_cycle.size() == 2, $sformatf(
          "%s: NAKs %p at %p, expected two", name, nak_log_seq, nak_log_cycle));
    if (nak_log_cycle.size() >= 2) begin
      nak_bound = second_at + NAK_DECODE;
      if (nak_log_cycle[0] + CTRL_MIN_GAP > nak_bound) nak_bound = nak_log_cycle[0] + CTRL_MIN_GAP;
      if (second != PAIR_REFUSED)
        check(nak_log_cycle[1] <= nak_bound, $sformatf(
              "%s: second NAK at %0d, bound %0d", name, nak_log_cycle[1], nak_bound));
      check(
          nak_log_seq[1] == (nak_log_cycle[1] >= good_end + NAK_DECODE ? next_seq : seq) &&
                nak_log_busy[1] == (second == PAIR_REFUSED && second_busy),
          $sformatf(
          "%s: second NAK at %0d carries %0d busy %0d, good END at %0d",
          name,
          nak_log_cycle[1],
          nak_log_seq[1],
          nak_log_busy[1],
          good_end
          ));

      // ACKS OWED BY THE GOOD END AND THE DUPLICATE
      check_ack_owed(name, good_end, next_seq, nak_log_cycle[1]);
      if (replay) check_ack_owed({name, ", duplicate"}, dup_start, next_seq, nak_log_cycle[1]);
    end
    check(sent_q[0].size() == 0, $sformatf("%s: good packet not delivered", name));
    check(!lc[1].nak_req && !lc[1].ack_req, $sformatf("%s: ACK or NAK still owed at the end", name
          ));
  endtask

  task automatic test_nak_e_moves_random();
    receiver_start();
    for (int trial = 0; trial < 16; trial++) nak_pair_trial(trial, trial);
  endtask

  // An error and the END of its packet, then one stray data word, END or END_NULL 1 to 24
  // cycles later. The receiver is still discarding, so the stray word is dropped.
  typedef enum {
    CASE_HDR_CRC,
    CASE_PAY_CRC,
    CASE_START_AHEAD,
    CASE_SHORT
  } discard_case_e;

  task automatic test_discard_stray(discard_case_e kind, string name);
    err_e code;
    code = kind == CASE_HDR_CRC ? ERR_HDR_CRC : kind == CASE_PAY_CRC ? ERR_PAY_CRC :
        kind == CASE_START_AHEAD ? ERR_SEQ_GAP : ERR_FRAMING;
    receiver_start();
    for (int stray = 0; stray < 3; stray++) begin
      for (int delay = 1; delay <= 24; delay++) begin
        int at;
        int end_at;
        int events_before;
        int code_before;
        logic [WORD_W:0] header;
        logic [WORD_W:0] payload;
        logic [63:0] words[$];
        logic [WORD_W:0] stray_word;
        logic [31:0] end_crc;
        int end_seq;
        string step;
        step = $sformatf("%s, stray %0d after %0d", name, stray, delay);
        bounce(1'b1);
        repeat (LATENCY + 10) @(posedge clk);
        clear_logs();
        events_before = lrx_events(1);
        code_before = err_count[1][0][code];
        header = header_of_length(kind == CASE_SHORT ? 2 : 1);
        if (kind == CASE_HDR_CRC) header[40] ^= 1'b1;
        payload = data_word();
        words   = '{payload[63:0]};

        send_word(1, start_word(kind == CASE_START_AHEAD ? 1 : 0), at);
        send_word(1, header, at);
        if (kind != CASE_HDR_CRC) send_word(1, payload, at);
        end_seq = kind == CASE_START_AHEAD ? 1 : 0;
        end_crc = kind == CASE_PAY_CRC ? ref_crc32_words(words) ^ 32'h1 : 32'h0;
        stray_word = end_word(stray == 1 ? CW_END : CW_END_NULL, 0, '0);
        if (stray == 0) stray_word = data_word();
        send_word(1, end_word(CW_END, end_seq, end_crc), end_at);
        repeat (delay - 1) @(negedge clk);
        send_word(1, stray_word, at);
        repeat (60) @(posedge clk);

        check(err_count[1][0][code] - code_before == 1 && lrx_events(1) - events_before == 1,
              $sformatf("%s: %0d receiver events, expected one", step, lrx_events(1) - events_before
              ));
        check_naks(step, 1, end_at + NAK_DECODE, 0);
      end
    end
  endtask

  // A START ahead owes a NAK and starts the discarding. The link goes down and comes up with
  // resume, the partner sending nothing. The bring-up ends the discarding, so no NAK follows,
  // and a later START ahead is a new SEQ_GAP with its own NAK.
  task automatic test_discard_resume();
    int downs[3] = '{10, 35, 60};
    foreach (downs[i]) begin
      int at;
      int gap_before;
      int resume_before;
      string step;
      step = $sformatf("discard resume, down %0d", downs[i]);
      real_fc_start();
      clear_logs();
      nak_log_on = 1'b1;
      inject_charge = 0;
      gap_before = err_count[1][0][ERR_SEQ_GAP];
      resume_before = resume_pulses[1];
      send_word(1, start_word(1), at);
      repeat (30) @(posedge clk);
      check_naks({step, " before"}, 1, at + NAK_DECODE, 0);

      @(negedge clk);
      phy_up = '{1'b0, 1'b0};
      repeat (downs[i]) @(negedge clk);
      phy_up = '{1'b1, 1'b1};
      while (!(fcl[0].link_up && fcl[1].link_up) && cycle - at < 2000) @(posedge clk);
      repeat (2) @(posedge clk);
      check(resume_pulses[1] == resume_before + 1, $sformatf("%s: no resume", step));
      clear_logs();
      repeat (2 * int'(cfg.ack_timeout) + 100) @(posedge clk);
      check_naks({step, " after"}, 0, 0, 0);

      send_word(1, start_word(1), at);
      repeat (30) @(posedge clk);
      check_naks({step, " new gap"}, 1, at + NAK_DECODE, 0);
      check(err_count[1][0][ERR_SEQ_GAP] - gap_before == 2, $sformatf(
            "%s: %0d SEQ_GAP events, expected two", step, err_count[1][0][ERR_SEQ_GAP] - gap_before
            ));
    end
  endtask

  // INIT (reply 0) or a control word with a bad CRC-16 on rx_data_i of side B at cycle
  // offset -2, -1 or 0 from the first cycle with phy_link_up_i high. Only the word at 0 counts,
  // so only then does an INIT with reply 1 follow soon, or a CW_CRC event.
  task automatic test_init_before_up();
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = -2; offset <= 0; offset++) begin
        int replies;
        int events_before;
        bit counts;
        string step;
        step   = $sformatf("%s at %0d from the rise", kind == 0 ? "INIT" : "bad CRC", offset);
        counts = offset == 0;
        real_fc_start();
        @(negedge clk);
        phy_up = '{1'b0, 1'b0};
        repeat (40) @(negedge clk);
        events_before = lrx_events(1);
        for (int c = -2; c <= 0; c++) begin
          if (c == offset) put_word(1, kind == 0 ? init_word(1'b0, 1'b0) : bad_crc_word());
          if (c == 0) phy_up[1] = 1'b1;
          if (c < 0) @(negedge clk);
        end

        replies = 0;
        repeat (40) begin
          @(posedge clk);
          if (tx_ctrl[1] && tx_data[1][47:44] == CW_INIT && tx_data[1][BODY_REPLY_BIT]) replies++;
        end
        if (kind == 0)
          check((replies > 0) == counts, $sformatf(
                "%s: %0d INITs with reply 1 in 40 cycles, the word %s",
                step,
                replies,
                counts ? "counts" : "is ignored"
                ));
        else
          check(lrx_events(1) - events_before == int'(counts), $sformatf(
                "%s: %0d receiver events", step, lrx_events(1) - events_before));
      end
    end
  endtask

  // phy_link_up_i of both sides falls at F. A control word with a bad CRC-16 at F - 1 counts
  // and is reported. At F and for 20 cycles after, neither a bad CRC-16 nor a type of 11 to
  // 15 is reported.
  task automatic test_noise_after_drop();
    real_fc_start();
    for (int offset = -1; offset <= 20; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int at;
        int events_before;
        string step;
        if (offset <= 0 && kind == 1) continue;
        step = $sformatf("%s at %0d from the fall", kind == 0 ? "bad CRC" : "unknown type", offset);
        events_before = lrx_events(1);
        for (int c = -1; c <= offset || c <= 0; c++) begin
          @(negedge clk);
          if (c == 0) phy_up = '{1'b0, 1'b0};
          if (c == offset)
            put_word(1, kind == 0 ? bad_crc_word() : ctrl_word(4'(11 + offset % 5), '0));
        end
        repeat (20) @(posedge clk);
        check(lrx_events(1) - events_before == int'(offset < 0), $sformatf(
              "%s: %0d receiver events", step, lrx_events(1) - events_before));

        @(negedge clk);
        phy_up = '{1'b1, 1'b1};
        at = cycle;
        while (!(fcl[0].link_up && fcl[1].link_up) && cycle - at < 2000) @(posedge clk);
        check(fcl[0].link_up && fcl[1].link_up, $sformatf("%s: link not up again", step));
        repeat (50) @(posedge clk);
      end
    end
  endtask

  // Side A sends packets 0 to 2 and hears nothing back, so it replays them until it asks for a
  // retrain (phy_retrain_o rises at R). Its PHY keeps the link up for ten cycles after R. An
  // ACK carrying 2 on rx_data_i at R + offset retires packets 0 and 1 only when it counts
  // (offset -3 or earlier), which shows in the first START of the replay after the resume.
  // Returns R less the cycle at which the traffic starts.
  task automatic retrain_run(bit inject, int offset, output int rise, output int first_seq);
    int start;
    int resume_before;
    int limit;
    real_fc_start();
    fixed_len = 2;
    lift_on_retrain = 1'b1;
    blackout[0] = 1'b1;
    @(negedge clk);
    start = cycle;
    packets_left[0] = 3;
    rise = -1;
    first_seq = -1;
    resume_before = resume_pulses[0];
    while (rise < 0 && cycle - start < 20_000) begin
      if (inject && cycle - start == offset)
        put_word(0, ctrl_word(CW_ACK, CW_BODY_W'(2) << BODY_SEQ_LSB));
      if (phy_retrain[0] === 1'b1) rise = cycle - start;
      @(negedge clk);
    end
    for (int c = 1; c <= 10; c++) begin
      if (inject && cycle - start == offset)
        put_word(0, ctrl_word(CW_ACK, CW_BODY_W'(2) << BODY_SEQ_LSB));
      phy_up[0] = 1'b1;
      @(negedge clk);
    end
    phy_up[0] = 1'b0;

    limit = cycle + 3000;
    while (resume_pulses[0] == resume_before && cycle < limit) @(posedge clk);
    while (first_seq < 0 && cycle < limit) begin
      @(posedge clk);
      if (tx_ctrl[0] && tx_data[0][47:44] == CW_START) first_seq = int'(tx_data[0][43:36]);
    end
    wait_drain("retrain run", 10_000);
  endtask

  task automatic test_ack_after_retrain();
    int offsets[10] = '{-3, -2, 1, 2, 3, 4, 5, 6, 7, 8};
    int probe_rise;
    int rise;
    int first_seq;
    retrain_run(1'b0, 0, probe_rise, first_seq);
    check(probe_rise > 0, "ACK at retrain: no retrain request");
    check(first_seq == 0, $sformatf("ACK at retrain: replay without ACK from %0d", first_seq));
    foreach (offsets[i]) begin
      string step;
      step = $sformatf("ACK at %0d from the retrain request", offsets[i]);
      retrain_run(1'b1, probe_rise + offsets[i], rise, first_seq);
      check(rise == probe_rise, $sformatf(
            "%s: request moved from %0d to %0d", step, probe_rise, rise));
      check(first_seq == (offsets[i] < -2 ? 2 : 0), $sformatf(
            "%s: replay starts at %0d", step, first_seq));
    end
  endtask

  // LINE RATE
  // Both directions at full load with credits to spare. Every link cycle must carry a packet
  // word or a control word, and the payload words per cycle must reach the figure that the
  // framing (START, header, END) and the ACK and CREDIT rate limits leave:
  // (1 - 2/16) * n / (n + 3) for a mean payload of n words.
  localparam int RATE_WINDOW = 20_000;

  task automatic test_line_rate(int len_mode, string name);
    int payload_before[2];
    int idle_before[2];
    int starts_before[2];
    int ends_before[2];
    int acks_before[2];
    int credits_before[2];
    int other_before[2];
    int release_before;
    real mean_len;
    real target;
    real measured;
    directed_start();
    fixed_len = len_mode;
    strict = 1'b1;
    release_before = release_max;
    release_max = 8;
    mean_len = (len_mode > 0) ? real'(len_mode) : (1.0 + MAX_PLEN) / 2.0;
    target = (1.0 - 2.0 / CTRL_MIN_GAP) * mean_len / (mean_len + 3.0);
    packets_left = '{1_000_000, 1_000_000};
    repeat (2000) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      payload_before[d] = wire_payload[d];
      idle_before[d] = wire_idle[d];
      starts_before[d] = wire_starts[d];
      ends_before[d] = wire_ends[d];
      acks_before[d] = wire_acks[d];
      credits_before[d] = wire_credits[d];
      other_before[d] = wire_other[d];
    end
    repeat (RATE_WINDOW) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      int payload;
      payload = wire_payload[d] - payload_before[d];
      measured = real'(payload) / RATE_WINDOW;
      $display(
          "%-10s side %0d payload %0.4f words/cycle (bound %0.4f), packets %0d, ACK %0d, credit %0d, other %0d, IDLE %0d",
          name, d, measured, target, wire_starts[d] - starts_before[d],
          wire_acks[d] - acks_before[d], wire_credits[d] - credits_before[d],
          wire_other[d] - other_before[d], wire_idle[d] - idle_before[d]);
      check(wire_idle[d] == idle_before[d], $sformatf(
            "%s: side %0d sent %0d IDLE words under full load", name, d,
            wire_idle[d] - idle_before[d]));
      // one packet of slack for the window edges
      check(real'(payload) >= target * RATE_WINDOW - MAX_PLEN, $sformatf(
            "%s: side %0d payload %0.4f words per cycle, below %0.4f", name, d, measured, target));
      check(wire_other[d] == other_before[d], $sformatf(
            "%s: side %0d sent control words other than ACK and CREDIT", name, d));
    end
    packets_left = '{0, 0};
    wait_drain(name, 50_000);
    release_max = release_before;
  endtask

  // OWN CHARGES IN THE ROOMS
  // Short packets on scarce credits, with the output model picking its next head as soon as
  // the current header is taken. The room watch checks every cycle that neither room counts
  // a taken header as still free.
  task automatic test_own_room();
    int release_before;
    directed_start();
    strict = 1'b1;
    fixed_len = 0;
    release_before = release_max;
    release_max = 600;
    eager_pick = 1'b1;
    room_watch = 1'b1;
    packets_left[0] = 600;
    wait_drain("own room", 400_000);
    eager_pick = 1'b0;
    room_watch = 1'b0;
    release_max = release_before;
  endtask

  // LEVEL REQUESTS
  // Bursts of short packets in both directions with the ports' own flow control. Once a
  // burst has settled, the last ACK on each wire must carry the partner's expected sequence
  // and the last credit limit must be R plus the window. The check comes long before the
  // ACK timeout and the credit refresh could resend a value that was lost.
  localparam int SETTLE_CYCLES = 4 * LATENCY + 2 * CTRL_MIN_GAP + 20;

  task automatic test_level_values();
    int release_before;
    real_fc_start();
    strict = 1'b1;
    gap_pct = 20;
    release_before = release_max;
    release_max = 40;
    for (int burst = 0; burst < 150; burst++) begin
      int start;
      packets_left = '{$urandom_range(3, 1), $urandom_range(3, 0)};
      start = cycle;
      while ((packets_left[0] + packets_left[1] > 0 || !outq_idle[0] || !outq_idle[1]) &&
             cycle - start < 5000)
        @(posedge clk);
      repeat (release_max + SETTLE_CYCLES) @(posedge clk);
      for (int d = 0; d < 2; d++) begin
        check(last_ack_value[1-d] == good_ends[d] % 256, $sformatf(
              "level values, burst %0d: last ACK towards side %0d carries %0d, %0d packets ended",
              burst, d, last_ack_value[1-d], good_ends[d] % 256));
        check(last_credit_value[1-d] == (received_count[d] + WINDOW) % 65536, $sformatf(
              "level values, burst %0d: last limit towards side %0d is %0d, R %0d", burst, d,
              last_credit_value[1-d], received_count[d]));
      end
      if (failed != 0) break;
    end
    wait_drain("level values", 50_000);
    release_max = release_before;
    gap_pct = 0;
  endtask

  // XOFF LATENCY
  // The flow-control and link shares of the XOFF round trip (Input SAQ bound in the
  // specification), on a link that carries nothing else. First one request alone, then the
  // last of four owed at once, as after a refresh tick with three other isolation queues in
  // link Xoff. The flow-control unit takes one request every second cycle.
  localparam int XOFF_TO_LINE = 4;  // request to XOFF on tx_data_o, alone
  localparam int XOFF_FOURTH_TO_LINE = 10;  // first request to the fourth XOFF on tx_data_o
  localparam int XOFF_DECODE = 3;  // rx_data_i to the decoded word

  function automatic prefix_t random_prefix();
    prefix_t p;
    p.len = turns_t'($urandom_range(1, NTURN));
    p.prefix = route_t'($urandom()) & prefix_mask(p.len);
    return p;
  endfunction

  task automatic ask_xoff(prefix_t owed[$]);
    while (owed.size() > 0) begin
      xoff_prefix_d[0] = owed[0];
      xoff_req_d[0] = 1'b1;
      @(negedge clk);
      while (!xoff_ack_w[0]) @(negedge clk);
      void'(owed.pop_front());
      @(negedge clk);
    end
    xoff_req_d[0] = 1'b0;
  endtask

  task automatic follow_xoff(string name, prefix_t owed[$], int line_budget);
    int start;
    xoff_tracked = owed[owed.size()-1];
    xoff_req_at = -1;
    xoff_taken_at = -1;
    xoff_line_at = -1;
    xoff_rx_at = -1;
    xoff_decoded_at = -1;
    xoff_track = 1'b1;
    @(negedge clk);
    ask_xoff(owed);
    start = cycle;
    while (xoff_decoded_at < 0 && cycle - start < 4 * LATENCY) @(posedge clk);
    xoff_track = 1'b0;
    $display("%s: requested %0d, taken %0d, tx_data_o %0d, rx_data_i %0d, decoded %0d", name,
             xoff_req_at, xoff_taken_at, xoff_line_at, xoff_rx_at, xoff_decoded_at);
    check(xoff_line_at >= 0 && xoff_line_at - xoff_req_at <= line_budget, $sformatf(
          "%s: XOFF on tx_data_o %0d cycles after the request, budget %0d", name,
          xoff_line_at - xoff_req_at, line_budget));
    check(xoff_rx_at - xoff_line_at == LATENCY, $sformatf("%s: channel took %0d cycles", name,
                                                           xoff_rx_at - xoff_line_at));
    check(xoff_decoded_at >= 0 && xoff_decoded_at - xoff_rx_at == XOFF_DECODE, $sformatf(
          "%s: XOFF decoded %0d cycles after rx_data_i, budget %0d", name,
          xoff_decoded_at - xoff_rx_at, XOFF_DECODE));
  endtask

  task automatic test_xoff_latency();
    prefix_t owed[$];
    real_fc_start();
    repeat (2 * CTRL_MIN_GAP) @(posedge clk);
    owed = '{random_prefix()};
    follow_xoff("XOFF alone", owed, XOFF_TO_LINE);
    repeat (2 * CTRL_MIN_GAP) @(posedge clk);
    owed = '{random_prefix(), random_prefix(), random_prefix(), random_prefix()};
    follow_xoff("fourth of four XOFFs", owed, XOFF_FOURTH_TO_LINE);
    repeat (LATENCY + 10) @(posedge clk);
  endtask

  task automatic run_directed();
    test_end_sequence();
    report("end seq");
    test_header_crc();
    report("header crc");
    test_framing_naks();
    test_unknown_type();
    report("unknown type");
    test_charge_writeoff();
    report("charge");
    test_lost_ack();
    report("lost ack");
    test_retrain();
    report("retrain");
    test_replay_ecc(1'b0);
    report("replay SBE");
    test_replay_ecc(1'b1);
    report("replay DBE");
    test_busy_nak();
    report("busy NAK");
    test_fence();
    report("fence");
    test_line_rate(1, "rate 1");
    test_line_rate(MAX_PLEN, "rate 32");
    test_line_rate(-1, "rate mix");
    test_own_room();
    report("own room");

    test_real_fc_dbe();
    report("fc DBE");
    strict = 1'b1;
    fixed_len = 0;
    run_phase("fc clean", 300, 200_000);
    test_real_fc_busy();
    report("fc busy");
    test_line_rate(1, "fc rate 1");
    test_line_rate(MAX_PLEN, "fc rate 32");
    test_line_rate(-1, "fc rate mix");
    test_level_values();
    report("level values");
    test_xoff_latency();
    report("xoff latency");
  endtask

  // CRC PACKAGE CHECK VALUES
  task automatic check_crc_package();
    logic [15:0] crc16_value;
    logic [31:0] crc32_value;
    crc16_value = pc_crc_pkg::crc16_next48(pc_crc_pkg::CRC16_INIT, "123456");
    crc16_value = pc_crc_pkg::crc16_byte(crc16_value, "7");
    crc16_value = pc_crc_pkg::crc16_byte(crc16_value, "8");
    crc16_value = pc_crc_pkg::crc16_byte(crc16_value, "9");
    check(crc16_value == 16'h29B1, $sformatf("CRC-16 check value %h", crc16_value));
    crc32_value =
        pc_crc_pkg::crc32_next64(pc_crc_pkg::CRC32_INIT, {"8", "7", "6", "5", "4", "3", "2", "1"});
    crc32_value = pc_crc_pkg::crc32_byte(crc32_value, "9") ^ pc_crc_pkg::CRC32_XOROUT;
    check(crc32_value == 32'hCBF43926, $sformatf("CRC-32 check value %h", crc32_value));
    check(ref_crc16_bytes('{"1", "2", "3", "4", "5", "6", "7", "8", "9"}) == 16'h29B1,
          "reference CRC-16 check value");
    check(ref_crc32_bytes('{"1", "2", "3", "4", "5", "6", "7", "8", "9"}) == 32'hCBF43926,
          "reference CRC-32 check value");
    for (int i = 0; i < 200; i++) begin
      logic [47:0] value48;
      logic [63:0] value64 [$];
      logic [31:0] state;
      value48 = {$urandom(), $urandom()};
      check(pc_crc_pkg::crc16(value48) == ref_crc16_48(value48), "CRC-16 random word");
      value64.delete();
      state = pc_crc_pkg::CRC32_INIT;
      for (int w = 0; w <= i % 5; w++) begin
        value64.push_back({$urandom(), $urandom()});
        state = pc_crc_pkg::crc32_next64(state, value64[w]);
      end
      check((state ^ pc_crc_pkg::CRC32_XOROUT) == ref_crc32_words(value64), "CRC-32 random words");
      state = pc_crc_pkg::CRC32_INIT;
      for (int w = 0; w < value64.size(); w++) begin
        state = pc_crc_pkg::crc32_state_part(state) ^ pc_crc_pkg::crc32_data_part(value64[w]);
      end
      check((state ^ pc_crc_pkg::CRC32_XOROUT) == ref_crc32_words(value64),
            "CRC-32 random words, state and data parts");
    end
  endtask

  // FIRST INIT
  // The first INIT of a bring-up is on tx_data_o 5 cycles after the first cycle with rst_n high
  // when the PHY is up already, and 4 cycles after the first cycle with phy_link_up_i high.
  task automatic first_init_after(bit by_reset, int expected);
    int rise;
    int seen;
    bit reply;
    @(negedge clk);
    rst_n = 1'b0;
    use_real_fc = 1'b1;
    phy_up = '{by_reset, by_reset};
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    if (!by_reset) begin
      repeat (20) @(negedge clk);
      phy_up = '{1'b1, 1'b1};
    end
    rise = cycle;
    seen = -1;
    repeat (12) begin
      @(posedge clk);
      #1;
      if (seen < 0 && tx_ctrl[0] && tx_data[0][47:44] == CW_INIT) begin
        seen  = cycle - rise;
        reply = tx_data[0][BODY_REPLY_BIT];
      end
    end
    check(seen == expected && !reply, $sformatf(
          "first INIT %0d cycles after the first cycle with %s high, expected %0d with reply 0",
          seen,
          by_reset ? "rst_n" : "phy_link_up_i",
          expected
          ));
  endtask

  task automatic test_first_init();
    first_init_after(1'b1, 5);
    first_init_after(1'b0, 4);
  endtask

  string only;  // name of one directed test run alone

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    directed_only = $test$plusargs("directed");
    flag_flip_only = $test$plusargs("header_flag_flip");
    void'($urandom(seed));
    $display("link_tb seed %0d", seed);
    rst_n = 1'b0;
    cycle = 0;
    corrupt_den = 0;
    drop_den = 0;
    refuse_pct = 0;
    bad_pct = 5;
    gap_pct = 10;
    xoff_den = 200;
    xoff_prefix_d = '{'0, '0};
    strict = 1'b1;
    packets_left = '{0, 0};

    check_crc_package();

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    bounce(1'b1);

    // One receiver framing case alone
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "retrain_limit_1": test_retrain_limit(1);
        "retrain_limit_2": test_retrain_limit(2);
        "retrain_limit_3": test_retrain_limit(3);
        "retrain_idle_timeout_1": test_retrain_idle(1, 1'b0);
        "retrain_idle_timeout_2": test_retrain_idle(2, 1'b0);
        "retrain_idle_nak_1": test_retrain_idle(1, 1'b1);
        "retrain_idle_nak_2": test_retrain_idle(2, 1'b1);
        "cut_phy_drop": test_cut_packet(DROP_PHY);
        "cut_peer_init": test_cut_packet(DROP_PEER_INIT);
        "cut_peer_reset": test_cut_packet(DROP_PEER_RESET);
        "start_in_header": test_start_in_header();
        "start_ahead": test_start_ahead();
        "start_dup_open": test_start_dup_open();
        "end_outside": test_end_outside(1'b0);
        "end_null_outside": test_end_outside(1'b1);
        "end_in_header": test_end_in_header(1'b0);
        "end_null_in_header": test_end_in_header(1'b1);
        "nak_start_twice": test_nak_start_twice();
        "nak_lost_null": test_nak_lost_null();
        "nak_gap_start": test_nak_gap_start();
        "nak_e_moves": test_nak_e_moves();
        "nak_e_moves_random": test_nak_e_moves_random();
        "discard_hdr_crc": test_discard_stray(CASE_HDR_CRC, "header CRC");
        "discard_pay_crc": test_discard_stray(CASE_PAY_CRC, "payload CRC");
        "discard_start_ahead": test_discard_stray(CASE_START_AHEAD, "START ahead");
        "discard_short": test_discard_stray(CASE_SHORT, "short packet");
        "discard_resume": test_discard_resume();
        "init_before_up": test_init_before_up();
        "noise_after_drop": test_noise_after_drop();
        "ack_after_retrain": test_ack_after_retrain();
        "reset_pulse": test_reset_pulse();
        "first_init": test_first_init();
        default: fail($sformatf("no test named %s", only));
      endcase
      report(only);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    if (flag_flip_only) begin
      test_header_flag_flip();
      report("flag flip");
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "link_tb failed");
      $finish;
    end

    if (!directed_only) begin
      // Clean traffic through more than one sequence wrap
      run_phase("clean", 700, 200_000);
      check(fc_lost[0] == 0 && fc_lost[1] == 0, "XOFF/XON words lost on a clean link");
      check(fc_seen[0] > 0 && fc_seen[1] > 0, "no XOFF/XON words seen");
      check(min_header_latency[0] == 3 && min_header_latency[1] == 3, $sformatf(
            "transmit latency from an offered header to its word on the link %0d/%0d",
            min_header_latency[0],
            min_header_latency[1]
            ));
      check(delivered[0] > 512 && delivered[1] > 512, "sequence did not wrap twice");

      // Refused headers, NAK and replay without channel errors
      strict = 1'b0;
      refuse_pct = 5;
      run_phase("refuse", 400, 200_000);
      check(refused[0] > 0 && refused[1] > 0, "no header was refused");
      check(replays[0] > 0 && replays[1] > 0, "refusals caused no replay");
      refuse_pct = 0;

      // Corrupted and dropped words in both directions
      corrupt_den = 400;
      drop_den = 1000;
      run_phase("errors", 1500, 1_000_000);
      check(nak_words[0] > 0 && nak_words[1] > 0, "channel errors caused no NAK");
      check(err_count[1][0][ERR_HDR_CRC] + err_count[0][0][ERR_HDR_CRC] > 0, "no header CRC error");
      check(err_count[1][0][ERR_PAY_CRC] + err_count[0][0][ERR_PAY_CRC] > 0,
            "no payload CRC error");
      check(err_count[1][0][ERR_CW_CRC] + err_count[0][0][ERR_CW_CRC] > 0, "no control CRC error");
      check(err_count[1][0][ERR_FRAMING] + err_count[0][0][ERR_FRAMING] > 0, "no framing error");
      corrupt_den = 0;
      drop_den = 0;

      // Retrain with resume in mid-traffic, nothing lost
      for (int d = 0; d < 2; d++) packets_left[d] = 300;
      repeat (3000) @(posedge clk);
      bounce(1'b0);
      run_phase("resume", 0, 200_000);
      check(lost[0] == 0 && lost[1] == 0, "packets lost without a sequence restart");

      // Sequence restart in mid-traffic, loss allowed but no duplicate
      for (int d = 0; d < 2; d++) packets_left[d] = 300;
      repeat (3000) @(posedge clk);
      bounce(1'b1);
      run_phase("restart", 200, 200_000);
      check(lost[0] + lost[1] > 0, "sequence restart lost nothing, so it was not exercised");

      // Port soft reset of each side in mid-traffic
      for (int side = 0; side < 2; side++) begin
        for (int d = 0; d < 2; d++) packets_left[d] = 300;
        repeat (3000) @(posedge clk);
        reset_side = side;
        bounce(1'b1);
        run_phase(side == 0 ? "reset A" : "reset B", 200, 200_000);
      end
      check(lost[0] + lost[1] > 0, "sequence restart lost nothing, so it was not exercised");
    end

    run_directed();

    $display("errors A lrx: cw_crc %0d hdr_crc %0d pay_crc %0d framing %0d gap %0d dup %0d",
             err_count[0][0][ERR_CW_CRC], err_count[0][0][ERR_HDR_CRC],
             err_count[0][0][ERR_PAY_CRC], err_count[0][0][ERR_FRAMING],
             err_count[0][0][ERR_SEQ_GAP], err_count[0][0][ERR_SEQ_DUP]);
    $display("errors B lrx: cw_crc %0d hdr_crc %0d pay_crc %0d framing %0d gap %0d dup %0d",
             err_count[1][0][ERR_CW_CRC], err_count[1][0][ERR_HDR_CRC],
             err_count[1][0][ERR_PAY_CRC], err_count[1][0][ERR_FRAMING],
             err_count[1][0][ERR_SEQ_GAP], err_count[1][0][ERR_SEQ_DUP]);
    $display("errors ltx: nak_rx %0d/%0d ack_timeout %0d/%0d", err_count[0][1][ERR_NAK_RX],
             err_count[1][1][ERR_NAK_RX], err_count[0][1][ERR_ACK_TIMEOUT],
             err_count[1][1][ERR_ACK_TIMEOUT]);

    // STATISTICS
    for (int s = 0; s < 2; s++) begin
      check(tx_pkt_count[s] == end_words[s], $sformatf(
            "side %0d: tx_pkt %0d, END words %0d", s, tx_pkt_count[s], end_words[s]));
      check(rx_pkt_count[s] == accepted[s], $sformatf(
            "side %0d: rx_pkt %0d, accepted %0d", s, rx_pkt_count[s], accepted[s]));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "link_tb failed");
    $finish;
  end

endmodule
