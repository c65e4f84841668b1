// Unit testbench of flow control: two ports joined by a lossy link model.
module fc_tb;
  import pc_pkg::*;

  localparam int NSIDE = 2;
  localparam int LINK_LATENCY = 24;
  localparam int BUFFER_CELLS = 256;
  localparam int UP_TIMEOUT = 3000;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int INIT_RESEND = 64;
  localparam int BUILD_CYCLES = 256;  // free list built one cell a cycle
  localparam int FIRST_CREDIT_CYCLES = 512;  // after a port reset
  localparam int FIRST_CREDIT_CHIP_CYCLES = 513;  // after rst_n rises

  typedef struct {
    int due;
    bit is_start;
    cw_type_e cw_type;
    logic [CW_BODY_W-1:0] body;
    cred_t charge;
    pkt_cells_t cells;
  } flight_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n = 1'b0;  // rst_n as the units see it, a cycle late
  int   seed = 1;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) unit_rst_n <= rst_n;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // DUTS
  pc_cfg_if cfg ();
  pc_fclink_if link[NSIDE] ();
  pc_linkctl_if ctl[NSIDE] ();
  pc_bufstat_if bufstat[NSIDE] ();
  pc_err_if err[NSIDE] ();

  logic [NSIDE-1:0] phy_up = '0;
  logic [NSIDE-1:0] phy_retrain;

  // drive values per side
  logic [NSIDE-1:0] retrain_req_d = '0;
  logic [NSIDE-1:0] restart_req_d = '0;
  logic [NSIDE-1:0] charge_valid_d = '0;
  pkt_cells_t charge_cells_d[NSIDE];
  logic [NSIDE-1:0] cw_ack_d = '0;
  logic [NSIDE-1:0] cw_valid_d = '0;
  cw_type_e cw_type_d[NSIDE];
  logic [CW_BODY_W-1:0] cw_body_d[NSIDE];
  logic [NSIDE-1:0] start_valid_d = '0;
  cred_t start_charge_d[NSIDE];
  pkt_cells_t start_cells_d[NSIDE];
  cell_cnt_t avail_d[NSIDE];
  logic [NSIDE-1:0] xoff_req_d = '0;
  logic [NSIDE-1:0] xoff_xon_d = '0;
  prefix_t xoff_prefix_d[NSIDE];

  assign cfg.iso_en = 1'b1;
  assign cfg.xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
  assign cfg.xon_cells = cell_cnt_t'(DEF_XON_CELLS);
  assign cfg.out_xoff_cells = cell_cnt_t'(DEF_OUT_XOFF_CELLS);
  assign cfg.out_xon_cells = cell_cnt_t'(DEF_OUT_XON_CELLS);
  assign cfg.ack_timeout = 16'(DEF_ACK_TIMEOUT);
  assign cfg.hol_timeout = 16'(DEF_HOL_TIMEOUT);
  assign cfg.port_fence = '0;
  logic [7:0] credit_window = 8'(DEF_CREDIT_WINDOW);
  logic [15:0] refresh_cycles = 16'(DEF_REFRESH_CYCLES);
  logic [3:0] retrain_limit = 4'(DEF_RETRAIN_LIMIT);
  logic [NPORT-1:0] port_rst = '0;
  assign cfg.credit_window = credit_window;
  assign cfg.refresh_cycles = refresh_cycles;
  assign cfg.retrain_limit = retrain_limit;
  assign cfg.port_rst = port_rst;

  for (genvar s = 0; s < NSIDE; s++) begin : g_side
    assign link[s].retrain_req = retrain_req_d[s];
    assign link[s].restart_req = restart_req_d[s];
    assign link[s].charge_valid = charge_valid_d[s];
    assign link[s].charge_cells = charge_cells_d[s];
    assign link[s].cw_ready = cw_ack_d[s];
    assign ctl[s].cw_valid = cw_valid_d[s];
    assign ctl[s].cw_type = cw_type_d[s];
    assign ctl[s].cw_body = cw_body_d[s];
    assign ctl[s].start_valid = start_valid_d[s];
    assign ctl[s].start_charge = start_charge_d[s];
    assign ctl[s].start_cells = start_cells_d[s];
    assign bufstat[s].avail_cells = avail_d[s];
    assign bufstat[s].xoff_req = xoff_req_d[s];
    assign bufstat[s].xoff_xon = xoff_xon_d[s];
    assign bufstat[s].xoff_prefix = xoff_prefix_d[s];

    pc_fc #(
        .PORT(s)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .phy_link_up_i(phy_up[s]),
        .phy_retrain_o(phy_retrain[s]),
        .cfg          (cfg),
        .link         (link[s]),
        .ctl          (ctl[s]),
        .bufstat      (bufstat[s]),
        .err          (err[s])
    );
  end

  // Every output the model looks at, gathered per side.
  logic [NSIDE-1:0] link_up;
  logic [NSIDE-1:0] seq_restart;
  logic [NSIDE-1:0] resume;
  logic [NSIDE-1:0] cw_req;
  logic [NSIDE-1:0] xoff_ack;
  cw_type_e cw_type_q[NSIDE];
  logic [CW_BODY_W-1:0] cw_body_q[NSIDE];
  cred_t tx_room[NSIDE];
  cred_t tx_charge[NSIDE];
  err_event_t err_ev[NSIDE];
  cell_cnt_t promised_cells[NSIDE];

  for (genvar s = 0; s < NSIDE; s++) begin : g_out
    assign link_up[s] = link[s].link_up;
    assign seq_restart[s] = link[s].seq_restart;
    assign resume[s] = link[s].resume;
    assign cw_req[s] = link[s].cw_req;
    assign cw_type_q[s] = link[s].cw_type;
    assign cw_body_q[s] = link[s].cw_body;
    assign tx_room[s] = link[s].tx_room;
    assign tx_charge[s] = link[s].tx_charge;
    assign xoff_ack[s] = bufstat[s].xoff_ack;
    assign err_ev[s] = err[s].ev;
    assign promised_cells[s] = bufstat[s].promised_cells;
  end

  // MODEL STATE
  flight_t flight[NSIDE][$];  // words on the wire from side s to the other side
  int occupied[NSIDE];  // cells held in the receive buffer of side s
  int reserved[NSIDE];  // free cells set aside, as for isolation queues
  int held_packets[NSIDE][$];
  cred_t model_limit[NSIDE];  // newest credit limit delivered to side s
  bit synced[NSIDE];  // a CREDIT arrived since side s came up without resume
  cred_t model_charge[NSIDE];
  cred_t last_credit_sent[NSIDE];
  int last_credit_cycle[NSIDE];
  int max_credit_interval[NSIDE];
  int max_offer_interval[NSIDE];  // last CREDIT taken to the next one first requested
  int credit_held[NSIDE];  // cycles the requested CREDIT has waited for the transmitter
  int credit_words[NSIDE];
  int packets[NSIDE];
  int restarts[NSIDE];
  int resumes[NSIDE];
  int credit_errors = 0;
  int retrain_errors[NSIDE];
  int retrain_fails[NSIDE];
  int drop_pct = 0;
  int ack_pct = 70;
  int send_pct = 0;
  int free_pct = 10;
  bit room_check = 1'b0;
  int credit_restarts[NSIDE];  // restarts brought up by a word with a credit limit
  prefix_t xoff_sent[$];
  bit xoff_sent_xon[$];
  int xoff_received = 0;
  int xoff_mismatch = 0;
  bit inject_pending = 1'b0;  // a made-up word for side 0, delivered ahead of the wire
  cw_type_e inject_type;
  logic [CW_BODY_W-1:0] inject_body;
  int charge_wait[NSIDE];
  int charge_words = 0;
  int merge_pct = 0;  // share of side 1 CREDIT words sent as ACK with the credit field
  int merged_words = 0;
  bit ack1_pending = 1'b0;  // a made-up word for side 1
  cw_type_e ack1_type;
  logic [CW_BODY_W-1:0] ack1_body;
  int drop_init[NSIDE];  // INIT words of side s still to be lost
  int drop_reply[NSIDE];  // INIT words with reply 1 of side s still to be lost
  int ack_hold[NSIDE];  // cycles the transmitter of side s takes no word
  bit init_stall[NSIDE];  // INIT spacing is not checked until the next INIT goes out
  bit inject_start = 1'b0;  // the made-up word for side 0 is a START
  cred_t inject_charge;
  pkt_cells_t inject_cells;
  cred_t rx_model[NSIDE];  // cells received by side s, from the STARTs it took
  int building[NSIDE];  // cycles the receive buffer of side s still reports no room
  int reset_end[NSIDE];
  int first_credit[NSIDE];  // cycle of the first nonzero CREDIT after reset_end

  // Promised cells: the advertised limit less the received count of PROMISE_LAG edges before
  localparam int PROMISE_LAG = 6;
  cred_t p_received[NSIDE];
  cred_t p_limit[NSIDE];
  cred_t p_lag[NSIDE][PROMISE_LAG];
  cell_cnt_t p_expect[NSIDE];
  bit p_up[NSIDE];  // link up before the edge just taken
  int p_checked = 0;
  int p_nonzero = 0;
  int p_wraps[NSIDE];
  logic [7:0] p_window;  // register settings as the last edge saw them
  logic [NPORT-1:0] p_port_rst;

  always @(posedge clk) begin
    p_window = credit_window;
    p_port_rst = unit_rst_n ? port_rst : '1;
  end

  // Bring-up model, stepped with the inputs that each DUT samples at a clock edge.
  typedef enum int {
    M_DOWN,
    M_INIT,
    M_UP,
    M_RETRAIN
  } model_state_e;
  model_state_e m_state[NSIDE];
  bit m_heard[NSIDE];
  bit m_reply_sent[NSIDE];
  bit m_peer_flag[NSIDE];
  bit m_been_up[NSIDE];
  bit m_restart[NSIDE];  // pulse expected after this edge
  bit m_resume[NSIDE];
  int m_start_cycle[NSIDE];
  int m_last_init[NSIDE];
  int m_first_heard[NSIDE];
  int m_init_words[NSIDE];
  bit acked_valid[NSIDE];  // the word that the transmitter model took at this edge
  cw_type_e acked_type[NSIDE];
  logic [CW_BODY_W-1:0] acked_body[NSIDE];
  bit rx_valid[NSIDE];  // the control word delivered at this edge
  cw_type_e rx_type[NSIDE];
  logic [CW_BODY_W-1:0] rx_body[NSIDE];
  logic [NPORT-1:0] port_rst_q = '0;

  function automatic logic ahead(cred_t a, cred_t b);
    cred_t diff;
    diff = a - b;
    return diff != 0 && !diff[CRED_W-1];
  endfunction

  task automatic model_clear();
    for (int s = 0; s < NSIDE; s++) begin
      flight[s].delete();
      held_packets[s].delete();
      occupied[s] = 0;
      reserved[s] = 0;
      model_limit[s] = '0;
      synced[s] = 1'b0;
      staged_valid[s] = 1'b0;
      model_charge[s] = '0;
      last_credit_sent[s] = '0;
      last_credit_cycle[s] = 0;
      max_credit_interval[s] = 0;
      max_offer_interval[s] = 0;
      credit_held[s] = 0;
      credit_words[s] = 0;
      packets[s] = 0;
      restarts[s] = 0;
      credit_restarts[s] = 0;
      resumes[s] = 0;
      retrain_errors[s] = 0;
      retrain_fails[s] = 0;
      drop_init[s] = 0;
      drop_reply[s] = 0;
      ack_hold[s] = 0;
      init_stall[s] = 1'b0;
      charge_wait[s] = 0;
      rx_model[s] = '0;
      building[s] = 0;
      reset_end[s] = 0;
      first_credit[s] = -1;
      p_received[s] = '0;
      p_limit[s] = '0;
      p_lag[s] = '{default: '0};
      p_expect[s] = '0;
      p_up[s] = 1'b0;
      p_wraps[s] = 0;
      m_state[s] = M_DOWN;
      m_heard[s] = 1'b0;
      m_reply_sent[s] = 1'b0;
      m_peer_flag[s] = 1'b0;
      m_been_up[s] = 1'b0;
      m_restart[s] = 1'b0;
      m_resume[s] = 1'b0;
      m_last_init[s] = -1;
      m_first_heard[s] = -1;
      m_init_words[s] = 0;
      acked_valid[s] = 1'b0;
      rx_valid[s] = 1'b0;
    end
  endtask

  // A credit limit reaches side p. It counts while the link is up and in the word that
  // brings the link up, after the counters restart. Flow control registers the limit first,
  // so it is staged here and reaches the room one cycle later.
  cred_t staged_limit[NSIDE];
  bit staged_valid[NSIDE];
  bit staged_sync[NSIDE];

  function automatic void take_limit(int p, cred_t value);
    staged_valid[p] = 1'b1;
    staged_limit[p] = value;
    staged_sync[p]  = 1'b1;
  endfunction

  function automatic void apply_limit(int p);
    if (staged_valid[p]) begin
      if (ahead(staged_limit[p], model_limit[p])) model_limit[p] = staged_limit[p];
      if (staged_sync[p]) synced[p] = 1'b1;
    end
    staged_valid[p] = 1'b0;
  endfunction

  // The link state sees phy_link_up_i through a register
  logic [NSIDE-1:0] phy_seen = '0;

  function automatic bit is_credit(cw_type_e t, logic [CW_BODY_W-1:0] body);
    return t == CW_CREDIT || (t == CW_ACK && body[BODY_CRVALID_BIT]);
  endfunction

  // The promised count after the edge just taken, from the inputs applied at that edge.
  // Called before the drives of the next edge are changed.
  task automatic promise_step(int p);
    cred_t window;
    cred_t start_total;
    cred_t candidate;
    cred_t received_base;
    cred_t received_next;
    cred_t difference;
    bit restart;
    restart = seq_restart[p];
    if (p_port_rst[p]) begin
      p_received[p] = '0;
      p_limit[p] = '0;
      p_lag[p] = '{default: '0};
      p_expect[p] = '0;
      p_up[p] = 1'b0;
      return;
    end

    window = (cred_t'(p_window) < cred_t'(avail_d[p])) ? cred_t'(p_window) :
        cred_t'(avail_d[p]);
    candidate = p_received[p] + window;
    start_total = start_charge_d[p] + cred_t'(start_cells_d[p]);
    received_base = restart ? '0 : p_received[p];
    received_next = received_base;
    if (start_valid_d[p] && ahead(start_total, p_received[p])) begin
      received_next = start_total;
    end else if (cw_valid_d[p] && cw_type_d[p] == CW_CHARGE && (p_up[p] || restart || resume[p])
                 && ahead(cw_body_d[p][BODY_CHARGE_LSB+:CRED_W], received_base)) begin
      received_next = cw_body_d[p][BODY_CHARGE_LSB+:CRED_W];
    end

    difference = p_limit[p] - p_lag[p][PROMISE_LAG-1];
    if (restart) begin
      p_expect[p] = '0;
    end else if (!ahead(p_limit[p], p_lag[p][PROMISE_LAG-1])) begin
      p_expect[p] = '0;
    end else if (difference >= cred_t'(2 ** CELL_CNT_W)) begin
      p_expect[p] = '1;
    end else begin
      p_expect[p] = cell_cnt_t'(difference);
    end

    if (restart) begin
      p_lag[p] = '{default: '0};
      p_limit[p] = '0;
    end else begin
      for (int i = PROMISE_LAG - 1; i > 0; i--) p_lag[p][i] = p_lag[p][i-1];
      p_lag[p][0] = p_received[p];
      if (ahead(candidate, p_limit[p])) p_limit[p] = candidate;
    end
    if (received_next < p_received[p] && !restart) p_wraps[p]++;
    p_received[p] = received_next;
    p_up[p] = link_up[p];

    check(promised_cells[p] == p_expect[p], $sformatf(
          "side %0d promised_cells %0d, expected %0d (limit %0d, received %0d lagged)",
          p,
          promised_cells[p],
          p_expect[p],
          p_limit[p],
          p_lag[p][PROMISE_LAG-1]
          ));
    p_checked++;
    if (p_expect[p] != 0) p_nonzero++;
  endtask

  // One clock edge of the bring-up rules for side p.
  task automatic model_step(int p);
    bit rx_init;
    bit rx_reply;
    bit rx_flag;
    m_restart[p] = 1'b0;
    m_resume[p] = 1'b0;
    rx_init = rx_valid[p] && rx_type[p] == CW_INIT;
    rx_reply = rx_body[p][BODY_REPLY_BIT];
    rx_flag = rx_body[p][BODY_RESUME_BIT];

    if (port_rst[p]) begin
      m_state[p]   = M_DOWN;
      m_been_up[p] = 1'b0;
      return;
    end
    if (restart_req_d[p]) m_been_up[p] = 1'b0;
    if (!phy_seen[p]) begin
      m_state[p] = M_DOWN;
      return;
    end

    // every INIT says whether the partner was heard and whether the link was ever up
    if (acked_valid[p] && acked_type[p] == CW_INIT) begin
      check(m_state[p] == M_INIT, $sformatf("side %0d INIT only while bringing up", p));
      check(acked_body[p][BODY_REPLY_BIT] == m_heard[p], $sformatf(
            "side %0d INIT reply bit %0d, heard %0d", p, acked_body[p][BODY_REPLY_BIT], m_heard[p]
            ));
      check(acked_body[p][BODY_RESUME_BIT] == m_been_up[p], $sformatf(
            "side %0d INIT resume bit %0d, expected %0d",
            p,
            acked_body[p][BODY_RESUME_BIT],
            m_been_up[p]
            ));
      if (init_stall[p]) begin
        init_stall[p] = 1'b0;
      end else if (m_last_init[p] < 0) begin
        check(cycle - m_start_cycle[p] <= 2, $sformatf(
              "side %0d first INIT %0d cycles into the bring-up", p, cycle - m_start_cycle[p]));
      end else if (m_first_heard[p] >= m_last_init[p]) begin
        check(cycle - m_first_heard[p] <= 2 && cycle - m_last_init[p] <= INIT_RESEND, $sformatf(
              "side %0d INIT answer %0d cycles after the first INIT heard",
              p,
              cycle - m_first_heard[p]
              ));
      end else begin
        check(cycle - m_last_init[p] == INIT_RESEND, $sformatf(
              "side %0d INIT resent after %0d cycles", p, cycle - m_last_init[p]));
      end
      m_last_init[p] = cycle;
      m_init_words[p]++;
    end

    case (m_state[p])
      M_DOWN: begin
        m_state[p] = M_INIT;
        m_start_cycle[p] = cycle;
        m_heard[p] = rx_init;
        m_peer_flag[p] = rx_init && rx_flag;
        m_reply_sent[p] = 1'b0;
        m_last_init[p] = -1;
        m_first_heard[p] = rx_init ? cycle : -1;
      end

      M_INIT: begin
        if (m_last_init[p] >= 0 && cycle - m_last_init[p] > INIT_RESEND && !init_stall[p]) begin
          check(1'b0, $sformatf("side %0d no INIT for %0d cycles", p, cycle - m_last_init[p]));
          m_last_init[p] = cycle;
        end
        if (retrain_req_d[p]) begin
          m_state[p] = M_RETRAIN;
        end else if (m_reply_sent[p] && rx_valid[p] && (!rx_init || rx_reply)) begin
          bit resume;
          resume = m_been_up[p] && (rx_init ? rx_flag : m_peer_flag[p]);
          m_state[p] = M_UP;
          m_been_up[p] = 1'b1;
          m_restart[p] = !resume;
          m_resume[p] = resume;
          if (!resume) begin
            model_charge[p] = '0;
            model_limit[p] = '0;
            rx_model[p] = '0;
            synced[p] = 1'b0;
            staged_valid[p] = 1'b0;
          end
          if (is_credit(rx_type[p], rx_body[p])) begin
            take_limit(p, rx_body[p][15:0]);
            if (!resume) credit_restarts[p]++;
          end
          if (rx_type[p] == CW_CHARGE && ahead(rx_body[p][BODY_CHARGE_LSB+:CRED_W], rx_model[p]))
            rx_model[p] = rx_body[p][BODY_CHARGE_LSB+:CRED_W];
        end
        if (rx_init) begin
          if (!m_heard[p]) m_first_heard[p] = cycle;
          m_heard[p] = 1'b1;
          m_peer_flag[p] = rx_flag;
        end
        if (acked_valid[p] && acked_type[p] == CW_INIT && acked_body[p][BODY_REPLY_BIT]) begin
          m_reply_sent[p] = 1'b1;
        end
      end

      M_UP: begin
        if (retrain_req_d[p]) begin
          m_state[p] = M_RETRAIN;
        end else if (rx_init && !rx_reply) begin
          m_state[p] = M_INIT;
          m_heard[p] = 1'b1;
          m_peer_flag[p] = rx_flag;
          m_reply_sent[p] = 1'b0;
          m_first_heard[p] = cycle;
          m_last_init[p] = cycle;
        end
      end

      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int s = 0; s < NSIDE; s++) model_step(s);
    end else begin
      for (int s = 0; s < NSIDE; s++) begin
        m_state[s]   = M_DOWN;
        m_been_up[s] = 1'b0;
        m_restart[s] = 1'b0;
        m_resume[s]  = 1'b0;
      end
    end
    for (int s = 0; s < NSIDE; s++) phy_seen[s] = unit_rst_n && !port_rst[s] && phy_up[s];
  end

  // Transmitter, link and receive buffer of both sides, one cycle at a time.
  // Outputs are sampled just before the edge and drives change just after it.
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    if (unit_rst_n) begin
      for (int s = 0; s < NSIDE; s++) promise_step(s);
      for (int s = 0; s < NSIDE; s++) begin
        int peer;
        peer = 1 - s;

        // effects of the edge just taken
        if (seq_restart[s]) restarts[s]++;
        if (resume[s]) resumes[s]++;
        if (err_ev[s].valid) begin
          if (err_ev[s].code == ERR_CREDIT) begin
            credit_errors++;
            if (credit_errors <= 5) begin
              $display("cycle %0d side %0d ERR_CREDIT syndrome %0d addr %0d", cycle, s,
                       err_ev[s].syndrome, err_ev[s].addr);
            end
          end
          if (err_ev[s].code == ERR_RETRAIN) retrain_errors[s]++;
          if (err_ev[s].code == ERR_RETRAIN_FAIL) retrain_fails[s]++;
        end
        check(link_up[s] == (m_state[s] == M_UP), $sformatf(
              "side %0d link_up %0d, model state %s", s, link_up[s], m_state[s].name()));
        check(seq_restart[s] == m_restart[s] && resume[s] == m_resume[s], $sformatf(
              "side %0d restart/resume pulse %0d%0d, expected %0d%0d",
              s,
              seq_restart[s],
              resume[s],
              m_restart[s],
              m_resume[s]
              ));
        check(phy_retrain[s] == (m_state[s] == M_RETRAIN), $sformatf(
              "side %0d phy_retrain_o %0d", s, phy_retrain[s]));
        if (room_check && link_up[s] && link_up[peer] && synced[s]) begin
          cred_t expected;
          expected = ahead(model_limit[s], model_charge[s]) ? model_limit[s] - model_charge[s] : '0;
          check(tx_room[s] == expected, $sformatf(
                "side %0d tx_room %0d, expected %0d (limit %0d charge %0d)",
                s,
                tx_room[s],
                expected,
                model_limit[s],
                model_charge[s]
                ));
          check(tx_charge[s] == model_charge[s], $sformatf(
                "side %0d tx_charge %0d, expected %0d", s, tx_charge[s], model_charge[s]));
        end
        if (cw_ack_d[s] && cw_type_q[s] == CW_CREDIT) credit_words[s]++;
        if (xoff_ack[s] && xoff_req_d[s]) begin
          xoff_sent.push_back(xoff_prefix_d[s]);
          xoff_sent_xon.push_back(xoff_xon_d[s]);
        end

        // receive buffer drains
        if (held_packets[s].size() > 0 && $urandom_range(99) < free_pct) begin
          occupied[s] -= held_packets[s].pop_front();
        end
        if ($urandom_range(199) == 0) begin
          reserved[s] = (reserved[s] == 0) ? SAQ_BOUND_CELLS : 0;
        end
        if (port_rst_q[s] && !port_rst[s]) begin
          building[s] = BUILD_CYCLES;
          reset_end[s] = cycle;
          first_credit[s] = -1;
        end
        port_rst_q[s] = port_rst[s];
        avail_d[s] = (occupied[s] + reserved[s] >= BUFFER_CELLS || building[s] > 0) ? '0 :
            cell_cnt_t'(BUFFER_CELLS - occupied[s] - reserved[s]);
        if (building[s] > 0) building[s]--;
        check(occupied[s] <= BUFFER_CELLS, $sformatf("side %0d buffer overrun", s));

        // transmitter: one word a cycle, control words first
        if (link_up[s] && tx_room[s] < cred_t'(MAX_PKT_CELLS)) charge_wait[s]++;
        else charge_wait[s] = 0;
        cw_ack_d[s] = 1'b0;
        charge_valid_d[s] = 1'b0;
        acked_valid[s] = 1'b0;
        if (!phy_up[s]) begin
        end else if (ack_hold[s] > 0) begin
          ack_hold[s]--;
        end else if (cw_req[s] && (cw_type_q[s] == CW_INIT || $urandom_range(99) < ack_pct)) begin
          flight_t f;
          bit lose;
          cw_ack_d[s] = 1'b1;
          acked_valid[s] = 1'b1;
          acked_type[s] = cw_type_q[s];
          acked_body[s] = cw_body_q[s];
          f.due = cycle + LINK_LATENCY;
          f.is_start = 1'b0;
          f.cw_type = cw_type_q[s];
          f.body = cw_body_q[s];
          if (f.cw_type == CW_CREDIT) begin
            if (last_credit_cycle[s] != 0 && cycle - last_credit_cycle[s] > max_credit_interval[s])
              max_credit_interval[s] = cycle - last_credit_cycle[s];
            if (last_credit_cycle[s] != 0 &&
                cycle - last_credit_cycle[s] - credit_held[s] > max_offer_interval[s])
              max_offer_interval[s] = cycle - last_credit_cycle[s] - credit_held[s];
            credit_held[s] = 0;
            check(!ahead(last_credit_sent[s], f.body[15:0]) || restarts[s] > 0, $sformatf(
                  "side %0d CREDIT moved back", s));
            check(!ahead(f.body[15:0], rx_model[s] + cred_t'(credit_window)), $sformatf(
                  "side %0d CREDIT %0d beyond %0d received plus the window",
                  s,
                  f.body[15:0],
                  rx_model[s]
                  ));
            if (first_credit[s] < 0 && f.body[15:0] != 0) first_credit[s] = cycle;
            last_credit_sent[s]  = f.body[15:0];
            last_credit_cycle[s] = cycle;
          end
          if (s == 1 && f.cw_type == CW_CREDIT && $urandom_range(99) < merge_pct) begin
            f.cw_type = CW_ACK;
            f.body[BODY_CRVALID_BIT] = 1'b1;
            merged_words++;
          end
          lose = $urandom_range(99) < drop_pct;
          if (f.cw_type == CW_INIT && drop_init[s] > 0) begin
            drop_init[s]--;
            lose = 1'b1;
          end
          if (f.cw_type == CW_INIT && f.body[BODY_REPLY_BIT] && drop_reply[s] > 0) begin
            drop_reply[s]--;
            lose = 1'b1;
          end
          if (!lose) flight[s].push_back(f);
        end else if (link_up[s] && charge_wait[s] >= int'(refresh_cycles) && refresh_cycles != 0) begin
          // short of credits for a refresh period: CHARGE writes off lost STARTs
          flight_t f;
          f.due = cycle + LINK_LATENCY;
          f.is_start = 1'b0;
          f.cw_type = CW_CHARGE;
          f.body = '0;
          f.body[BODY_CHARGE_LSB+:CRED_W] = tx_charge[s];
          flight[s].push_back(f);
          charge_wait[s] = 0;
          charge_words++;
        end else if (link_up[s] && $urandom_range(99) < send_pct) begin
          pkt_cells_t cells;
          cells = pkt_cells_t'(1 + $urandom_range(MAX_PKT_CELLS - 1));
          if (tx_room[s] >= CRED_W'(cells)) begin
            flight_t f;
            charge_valid_d[s] = 1'b1;
            charge_cells_d[s] = cells;
            f.due = cycle + LINK_LATENCY;
            f.is_start = 1'b1;
            f.charge = tx_charge[s];
            f.cells = cells;
            flight[s].push_back(f);
            model_charge[s] += CRED_W'(cells);
            packets[s]++;
          end
        end
        if (cw_req[s] && cw_type_q[s] == CW_CREDIT && !cw_ack_d[s]) credit_held[s]++;
      end

      // deliveries, one word a cycle each way
      for (int s = 0; s < NSIDE; s++) apply_limit(s);
      for (int s = 0; s < NSIDE; s++) begin
        int peer;
        peer = 1 - s;
        cw_valid_d[peer] = 1'b0;
        start_valid_d[peer] = 1'b0;
        rx_valid[peer] = 1'b0;
        if (!phy_up[s] || !phy_up[peer]) flight[s].delete();
        if (peer == 0 && inject_pending && inject_start) begin
          inject_pending = 1'b0;
          inject_start = 1'b0;
          start_valid_d[peer] = 1'b1;
          start_charge_d[peer] = inject_charge;
          start_cells_d[peer] = inject_cells;
          if (ahead(inject_charge + cred_t'(inject_cells), rx_model[peer])) begin
            rx_model[peer] = inject_charge + cred_t'(inject_cells);
          end
        end else if (peer == 0 && inject_pending) begin
          inject_pending   = 1'b0;
          cw_valid_d[peer] = 1'b1;
          cw_type_d[peer]  = inject_type;
          cw_body_d[peer]  = inject_body;
          rx_valid[peer]   = 1'b1;
          rx_type[peer]    = inject_type;
          rx_body[peer]    = inject_body;
          if (link_up[peer] && is_credit(inject_type, inject_body)) begin
            staged_valid[peer] = 1'b1;
            staged_limit[peer] = inject_body[15:0];
            staged_sync[peer]  = 1'b0;
          end
          if (link_up[peer] && inject_type == CW_CHARGE && ahead(
                  inject_body[BODY_CHARGE_LSB+:CRED_W], rx_model[peer]
              )) begin
            rx_model[peer] = inject_body[BODY_CHARGE_LSB+:CRED_W];
          end
        end else if (peer == 1 && ack1_pending) begin
          ack1_pending = 1'b0;
          cw_valid_d[peer] = 1'b1;
          cw_type_d[peer] = ack1_type;
          cw_body_d[peer] = ack1_body;
          rx_valid[peer] = 1'b1;
          rx_type[peer] = ack1_type;
          rx_body[peer] = ack1_body;
        end else if (flight[s].size() > 0 && flight[s][0].due <= cycle) begin
          flight_t f;
          f = flight[s].pop_front();
          if (f.is_start) begin
            if (link_up[peer]) begin
              start_valid_d[peer]  = 1'b1;
              start_charge_d[peer] = f.charge;
              start_cells_d[peer]  = f.cells;
              if (ahead(f.charge + cred_t'(f.cells), rx_model[peer])) begin
                rx_model[peer] = f.charge + cred_t'(f.cells);
              end
              occupied[peer] += int'(f.cells);
              held_packets[peer].push_back(int'(f.cells));
            end
          end else begin
            cw_valid_d[peer] = 1'b1;
            cw_type_d[peer]  = f.cw_type;
            cw_body_d[peer]  = f.body;
            rx_valid[peer]   = 1'b1;
            rx_type[peer]    = f.cw_type;
            rx_body[peer]    = f.body;
            if (link_up[peer] && is_credit(f.cw_type, f.body)) take_limit(peer, f.body[15:0]);
            if (link_up[peer] && f.cw_type == CW_CHARGE && ahead(
                    f.body[BODY_CHARGE_LSB+:CRED_W], rx_model[peer]
                )) begin
              rx_model[peer] = f.body[BODY_CHARGE_LSB+:CRED_W];
            end
            if (f.cw_type == CW_XOFF || f.cw_type == CW_XON) begin
              prefix_t p;
              bit xon;
              p   = '{len: f.body[33:30], prefix: f.body[29:0]};
              xon = f.cw_type == CW_XON;
              xoff_received++;
              if (xoff_sent.size() == 0 || xoff_sent[0] != p || xoff_sent_xon[0] != xon) begin
                xoff_mismatch++;
              end
              if (xoff_sent.size() > 0) begin
                void'(xoff_sent.pop_front());
                void'(xoff_sent_xon.pop_front());
              end
            end
          end
        end
      end
    end else begin
      cw_ack_d = '0;
      charge_valid_d = '0;
      cw_valid_d = '0;
      start_valid_d = '0;
      for (int s = 0; s < NSIDE; s++) begin
        avail_d[s] = '0;
        building[s] = BUILD_CYCLES;
        reset_end[s] = cycle;
        first_credit[s] = -1;
        acked_valid[s] = 1'b0;
        rx_valid[s] = 1'b0;
      end
    end
  end

  // TEST STEPS
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_up(input string what);
    int waited;
    waited = 0;
    while (!(link_up[0] && link_up[1]) && waited < UP_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(link_up[0] && link_up[1], $sformatf(
          "%s: both links up within %0d cycles", what, UP_TIMEOUT));
  endtask

  // Both PHYs drop and come back, as after a retrain.
  task automatic phy_bounce(input int down_cycles);
    phy_up = '0;
    idle(down_cycles);
    phy_up = '1;
  endtask

  task automatic test_init();
    int r0;
    int r1;
    phy_up = '1;
    wait_up("first INIT exchange");
    idle(2);
    check(restarts[0] == 1 && restarts[1] == 1 && resumes[0] == 0 && resumes[1] == 0, $sformatf(
          "restart pulses %0d %0d, resume pulses %0d %0d",
          restarts[0],
          restarts[1],
          resumes[0],
          resumes[1]
          ));
    idle(200);
    r0 = restarts[0];
    r1 = restarts[1];
    check(link_up == 2'b11, "links stay up");
    idle(FIRST_CREDIT_CYCLES);
    check(tx_room[0] == 16'(DEF_CREDIT_WINDOW) && tx_room[1] == 16'(DEF_CREDIT_WINDOW), $sformatf(
          "first CREDIT gives the window, %0d %0d", tx_room[0], tx_room[1]));
    check_first_credit("chip reset", FIRST_CREDIT_CHIP_CYCLES);
  endtask

  task automatic check_first_credit(input string what, input int limit);
    for (int s = 0; s < NSIDE; s++) begin
      check(first_credit[s] >= 0 && first_credit[s] - reset_end[s] <= limit,
            $sformatf(
            "%s: side %0d first nonzero CREDIT %0d cycles after reset",
            what,
            s,
            first_credit[s] - reset_end[s]
            ));
    end
  endtask

  // Counts restarts and resumes over a bring-up and checks that the link then stays up.
  task automatic bring_up_outcome(input string what, input int restart_expected,
                                  input int resume_expected, input int restarts_before[NSIDE],
                                  input int resumes_before[NSIDE]);
    wait_up(what);
    idle(3 * DEF_REFRESH_CYCLES);
    check(link_up == 2'b11, $sformatf("%s: links stay up", what));
    for (int s = 0; s < NSIDE; s++) begin
      check(
          restarts[s] - restarts_before[s] == restart_expected &&
                resumes[s] - resumes_before[s] == resume_expected,
          $sformatf(
          "%s: side %0d restarts %0d resumes %0d",
          what,
          s,
          restarts[s] - restarts_before[s],
          resumes[s] - resumes_before[s]
          ));
    end
  endtask

  // Lost INIT words: the first INIT, the first reply, and an INIT sent while the partner
  // PHY is still down. Each bring-up must end in one restart per side and stay up.
  task automatic test_lost_init();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    room_check = 1'b0;
    for (int n = 0; n < 4; n++) begin
      restarts_before = restarts;
      resumes_before = resumes;
      phy_up = '0;
      idle(20);
      case (n)
        0: drop_init[0] = 1;
        1: drop_reply[1] = 1;
        2: begin
          drop_init[0]  = 1;
          drop_reply[0] = 1;
        end
        default: ;
      endcase
      if (n == 3) begin
        phy_up[0] = 1'b1;
        idle(30 + $urandom_range(40));
        phy_up[1] = 1'b1;
      end else begin
        phy_up = '1;
      end
      bring_up_outcome($sformatf("lost INIT case %0d", n), 0, 1, restarts_before, resumes_before);
      check(drop_init[0] == 0 && drop_reply[0] == 0 && drop_reply[1] == 0, $sformatf(
            "lost INIT case %0d: the words to lose were sent", n));
    end
    room_check = 1'b1;
  endtask

  // Partner restarts while the link is up: a PHY drop seen on one side only (both resume),
  // and an INIT with reply 1 that must be ignored.
  task automatic test_partner_restart();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    restarts_before = restarts;
    resumes_before = resumes;
    room_check = 1'b0;
    send_pct = 30;
    phy_up[1] = 1'b0;
    idle(25);
    phy_up[1] = 1'b1;
    idle(2);
    check(link_up[0], "partner PHY drop is not seen before its INIT");
    send_pct = 0;
    bring_up_outcome("partner INIT with resume while up", 0, 1, restarts_before, resumes_before);

    restarts_before = restarts;
    resumes_before = resumes;
    inject_type = CW_INIT;
    inject_body = '0;
    inject_body[BODY_REPLY_BIT] = 1'b1;
    inject_body[BODY_RESUME_BIT] = 1'($urandom);
    inject_pending = 1'b1;
    idle(4);
    check(link_up == 2'b11, "INIT with reply 1 while up is ignored");
    check(restarts == restarts_before && resumes == resumes_before, "no pulse for INIT reply 1");
    room_check = 1'b1;
  endtask

  // Credit limits of side 1 merged into ACKs, as the transmitter does when both are due, and an
  // ACK without the credit field, which must leave the limit alone.
  task automatic test_ack_credit();
    int merged_before;
    merged_before = merged_words;
    merge_pct = 50;
    test_traffic(1500, "traffic with credits in ACKs");
    merge_pct = 0;
    check(merged_words - merged_before > 5, $sformatf(
          "%0d credit limits went in ACKs", merged_words - merged_before));
    inject_type = CW_ACK;
    inject_body = '0;
    inject_body[15:0] = model_limit[0] + 16'd200;
    inject_pending = 1'b1;
    idle(4);
    check(tx_room[0] <= cred_t'(credit_window), $sformatf(
          "ACK without the credit field leaves the limit, room %0d", tx_room[0]));
  endtask

  // Retrains of side 1 in a row. An ACK that advances U in between restarts the series.
  task automatic retrain_once();
    @(negedge clk);
    retrain_req_d[1] = 1'b1;
    @(negedge clk);
    retrain_req_d[1] = 1'b0;
    idle(5);
    phy_bounce(30);
    wait_up("INIT after a retrain of a series");
  endtask

  task automatic inject_ack_side1(input lseq_t seq);
    @(negedge clk);
    ack1_type = CW_ACK;
    ack1_body = '0;
    ack1_body[BODY_SEQ_LSB+:LSEQ_W] = seq;
    ack1_pending = 1'b1;
    idle(3);
  endtask

  task automatic test_retrain_series();
    int fails;
    room_check = 1'b0;
    retrain_limit = 4'd2;
    fails = retrain_fails[1];
    inject_ack_side1(8'd3);
    retrain_once();
    inject_ack_side1(8'd3);  // not ahead of U, no progress
    inject_ack_side1(8'd200);  // behind U, no progress
    retrain_once();
    idle(2);
    check(retrain_fails[1] == fails + 1, "series without progress fails at the limit");
    retrain_once();
    inject_ack_side1(8'd4);  // U advances
    retrain_once();
    idle(2);
    check(retrain_fails[1] == fails + 1, "ACK that advances U restarts the series");
    retrain_once();
    idle(2);
    check(retrain_fails[1] == fails + 2, "series fails again without progress");
    retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    room_check = 1'b1;
  endtask

  // With nothing moving, every CREDIT is the cells received plus the window.
  task automatic check_idle_limit();
    for (int s = 0; s < NSIDE; s++) begin
      check(last_credit_sent[s] == rx_model[s] + cred_t'(credit_window), $sformatf(
            "side %0d idle CREDIT %0d, received %0d", s, last_credit_sent[s], rx_model[s]));
    end
  endtask

  task automatic test_traffic(input int cycles, input string what);
    int packets_before;
    packets_before = packets[0] + packets[1];
    room_check = 1'b1;
    send_pct = 60;
    idle(cycles);
    send_pct = 0;
    idle(4 * LINK_LATENCY);
    check(packets[0] + packets[1] - packets_before > cycles / 40, $sformatf(
          "%s: %0d packets moved", what, packets[0] + packets[1] - packets_before));
  endtask

  // Slow draining fills the receive buffers, so the free space limits the credits.
  task automatic test_full_buffer();
    int peak;
    peak = 0;
    room_check = 1'b1;
    free_pct = 2;
    send_pct = 80;
    repeat (4000) begin
      @(negedge clk);
      if (occupied[1] > peak) peak = occupied[1];
    end
    send_pct = 0;
    free_pct = 10;
    check(peak > BUFFER_CELLS - 2 * MAX_PKT_CELLS, $sformatf("buffer filled to %0d cells", peak));
    idle(3000);
  endtask

  task automatic test_refresh();
    free_pct = 100;
    idle(600);
    for (int s = 0; s < NSIDE; s++) begin
      max_credit_interval[s] = 0;
      max_offer_interval[s] = 0;
      last_credit_cycle[s]   = 0;
    end
    idle(2000);

    // The period ends when the CREDIT is requested, because the transmitter model holds words
    // back at random.
    for (int s = 0; s < NSIDE; s++) begin
      check(
          max_credit_interval[s] >= DEF_REFRESH_CYCLES - 8 &&
                max_offer_interval[s] <= DEF_REFRESH_CYCLES + 8,
          $sformatf("side %0d idle CREDIT interval %0d, requested after %0d", s,
                    max_credit_interval[s], max_offer_interval[s]));
    end
    check_idle_limit();
    free_pct = 10;
  endtask

  task automatic test_xoff();
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      xoff_req_d[0] = 1'b1;
      xoff_xon_d[0] = 1'($urandom);
      xoff_prefix_d[0] = '{len: 4'(1 + $urandom_range(9)), prefix: 30'($urandom)};
      // The input queues may change the word they ask for while it waits, as a higher-priority
      // XON or SAQ comes up. The word taken is the one shown with the acknowledge.
      while (!xoff_ack[0]) begin
        @(negedge clk);
        if (!xoff_ack[0] && $urandom_range(3) == 0) begin
          xoff_xon_d[0] = 1'($urandom);
          xoff_prefix_d[0] = '{len: 4'(1 + $urandom_range(9)), prefix: 30'($urandom)};
        end
      end
      // taken at the clock edge that ends the cycle of the acknowledge
      @(negedge clk);
      xoff_req_d[0] = 1'b0;
      idle($urandom_range(3));
    end
    idle(4 * LINK_LATENCY);
    check(xoff_received == 40 && xoff_mismatch == 0 && xoff_sent.size() == 0, $sformatf(
          "XOFF/XON words received %0d, mismatched %0d", xoff_received, xoff_mismatch));
  endtask

  task automatic test_retrain();
    cred_t charge0;
    int resumes_before;
    int restarts_before;
    charge0 = tx_charge[0];
    resumes_before = resumes[0] + resumes[1];
    restarts_before = restarts[0] + restarts[1];
    @(negedge clk);
    retrain_req_d[0] = 1'b1;
    @(negedge clk);
    retrain_req_d[0] = 1'b0;
    @(negedge clk);
    check(phy_retrain[0] && !link_up[0], "retrain request reaches the PHY");
    idle(10);
    check(phy_retrain[0], "retrain held until the PHY drops");
    room_check = 1'b0;
    phy_bounce(40);
    check(!phy_retrain[0], "retrain released once the PHY dropped");
    wait_up("INIT after a retrain");
    idle(2);
    check(
        resumes[0] + resumes[1] == resumes_before + 2 &&
              restarts[0] + restarts[1] == restarts_before,
        "retrain resumes on both sides");
    check(tx_charge[0] == charge0, "charge kept over a retrain");
    check(retrain_errors[0] > 0, "ERR_RETRAIN reported");
    idle(4 * LINK_LATENCY);
    // lost START words leave charges that the next START writes off
    room_check = 1'b1;
  endtask

  task automatic test_retrain_fail();
    retrain_limit = 4'd2;
    for (int n = 0; n < 2; n++) begin
      @(negedge clk);
      retrain_req_d[1] = 1'b1;
      @(negedge clk);
      retrain_req_d[1] = 1'b0;
      room_check = 1'b0;
      idle(5);
      phy_bounce(30);
      wait_up("INIT after a retrain of a series");
    end
    idle(2);
    check(retrain_fails[1] == 1, $sformatf(
          "ERR_RETRAIN_FAIL after two retrains, %0d", retrain_fails[1]));
    retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    room_check = 1'b1;
  endtask

  task automatic test_soft_reset();
    int restarts_before;
    restarts_before = restarts[0];
    send_pct = 60;
    idle(100);
    room_check  = 1'b0;
    port_rst[1] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(!link_up[1], "soft reset takes the link down");
    idle(30);
    send_pct = 0;
    port_rst[1] = 1'b0;
    // access in the first cycle after the reset: a control word arrives at once
    wait_up("INIT after a soft reset of the peer");
    idle(2);
    check(restarts[0] > restarts_before, "peer reset restarts this side too");
    check(tx_charge[0] == model_charge[0] && tx_charge[1] == 0, "charges restart at zero");
    idle(FIRST_CREDIT_CYCLES);
    check_first_credit("soft reset", FIRST_CREDIT_CYCLES);
    room_check = 1'b1;
  endtask

  // A chip reset of one cycle under traffic. Both ports come up without resume, and an INIT
  // is answered in the first cycle that the units are out of reset.
  task automatic test_reset_pulse();
    int restarts_before[NSIDE];
    int resumes_before[NSIDE];
    send_pct = 60;
    idle(500);
    restarts_before = restarts;
    resumes_before = resumes;
    room_check = 1'b0;
    check(link_up == 2'b11, "links up before a one-cycle chip reset");
    rst_n = 1'b0;
    @(negedge clk);
    check(link_up == 2'b11, "the units enter reset a cycle after rst_n falls");
    rst_n = 1'b1;
    send_pct = 0;
    @(negedge clk);
    check(link_up == 2'b00, "links down after a one-cycle chip reset");
    wait_up("INIT after a one-cycle chip reset");
    idle(2);
    for (int s = 0; s < NSIDE; s++) begin
      check(restarts[s] == restarts_before[s] + 1 && resumes[s] == resumes_before[s], $sformatf(
            "side %0d after a one-cycle chip reset: %0d restarts, %0d resumes",
            s,
            restarts[s] - restarts_before[s],
            resumes[s] - resumes_before[s]
            ));
    end
    check(tx_charge[0] == model_charge[0] && tx_charge[1] == model_charge[1],
          "charges restart after a one-cycle chip reset");
    idle(FIRST_CREDIT_CHIP_CYCLES);
    check_first_credit("one-cycle chip reset", FIRST_CREDIT_CHIP_CYCLES);
    room_check = 1'b1;
  endtask

  task automatic test_lossy();
    drop_pct   = 5;
    room_check = 1'b0;
    for (int n = 0; n < 6; n++) begin
      send_pct = 40;
      idle(300);
      send_pct = 0;
      phy_bounce(20);
      wait_up("INIT with lost control words");
    end
    send_pct = 40;
    idle(2000);
    drop_pct = 0;
    send_pct = 0;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
  endtask

  // Full load with a wide window until the received counts wrap, then a restart.
  task automatic test_promised_wrap();
    int wraps_before[NSIDE];
    int waited;
    wraps_before = p_wraps;
    credit_window = 8'd255;
    free_pct = 100;
    send_pct = 100;
    waited = 0;
    while ((p_wraps[0] == wraps_before[0] || p_wraps[1] == wraps_before[1]) && waited < 150000) begin
      @(negedge clk);
      waited++;
    end
    check(p_wraps[0] > wraps_before[0] && p_wraps[1] > wraps_before[1], $sformatf(
          "received counts wrapped %0d %0d times", p_wraps[0] - wraps_before[0],
          p_wraps[1] - wraps_before[1]));
    idle(500);

    // The window goes back to its default in a reset of both ports, because a limit never
    // moves back.
    room_check = 1'b0;
    send_pct = 0;
    port_rst[1:0] = 2'b11;
    idle(30);
    credit_window = 8'(DEF_CREDIT_WINDOW);
    port_rst[1:0] = 2'b00;
    wait_up("restart after a wrap");
    send_pct = 100;
    idle(1000);
    send_pct = 0;
    free_pct = 10;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    room_check = 1'b1;
  endtask

  // A CREDIT behind the current limit is reported and ignored.
  task automatic test_bad_credit();
    cred_t room;
    int errors_before;
    idle(4 * LINK_LATENCY);
    room = tx_room[0];
    errors_before = credit_errors;
    inject_type = CW_CREDIT;
    inject_body = '0;
    inject_body[15:0] = model_limit[0] - 16'd100;
    inject_pending = 1'b1;
    idle(4);
    check(credit_errors == errors_before + 1, "ERR_CREDIT for a limit that moved back");
    check(tx_room[0] == room, "limit that moved back is ignored");
  endtask

  // A refresh period under the ACK and CREDIT gap is raised to the gap.
  task automatic test_short_refresh();
    refresh_cycles = 16'd4;
    free_pct = 100;
    idle(600);
    for (int s = 0; s < NSIDE; s++) begin
      max_credit_interval[s] = 0;
      max_offer_interval[s] = 0;
      last_credit_cycle[s]   = 0;
    end
    idle(1000);
    for (int s = 0; s < NSIDE; s++) begin
      check(max_credit_interval[s] >= CTRL_MIN_GAP && max_offer_interval[s] <= CTRL_MIN_GAP + 8,
            $sformatf("side %0d CREDIT interval %0d, requested after %0d, refresh period 4", s,
                      max_credit_interval[s], max_offer_interval[s]));
    end
    refresh_cycles = 16'(DEF_REFRESH_CYCLES);
    free_pct = 10;
    idle(2 * DEF_REFRESH_CYCLES);
  endtask

  // With refresh off and nothing moving no CREDIT goes out, for longer than the refresh timer
  // can count. Turning refresh on again sends one at once.
  task automatic test_refresh_off();
    int words_before[NSIDE];
    int cycle_on;
    free_pct = 100;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    refresh_cycles = '0;
    idle(2 * CTRL_MIN_GAP);
    words_before = credit_words;
    idle(70000);
    check(credit_words == words_before, $sformatf(
          "no CREDIT with refresh off, %0d and %0d sent",
          credit_words[0] - words_before[0], credit_words[1] - words_before[1]));
    refresh_cycles = 16'(DEF_REFRESH_CYCLES);
    cycle_on = cycle;
    idle(CTRL_MIN_GAP);
    for (int s = 0; s < NSIDE; s++) begin
      check(last_credit_cycle[s] > cycle_on, $sformatf(
            "side %0d CREDIT %0d cycles after refresh was turned on", s,
            last_credit_cycle[s] - cycle_on));
    end
    free_pct = 10;
  endtask

  // A CHARGE ahead of the received count moves the count, as after lost STARTs.
  task automatic test_charge_ahead();
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    inject_type = CW_CHARGE;
    inject_body = '0;
    inject_body[BODY_CHARGE_LSB+:CRED_W] = rx_model[0] + cred_t'(10);
    inject_pending = 1'b1;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    check_idle_limit();
  endtask

  // A replay word that cannot be sent again clears the resume flag, so the next bring-up
  // restarts both sides.
  task automatic test_restart_request();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    restarts_before = restarts;
    resumes_before = resumes;
    room_check = 1'b0;
    @(negedge clk);
    restart_req_d[0] = 1'b1;
    @(negedge clk);
    restart_req_d[0] = 1'b0;
    retrain_req_d[0] = 1'b1;
    @(negedge clk);
    retrain_req_d[0] = 1'b0;
    idle(5);
    phy_bounce(30);
    bring_up_outcome("bring-up after a restart request", 1, 0, restarts_before, resumes_before);
    room_check = 1'b1;
  endtask

  // Side 1's INIT reply is lost in a bring-up without resume, so side 0 comes up on the CREDIT
  // that follows. The limit in that word must land on the restarted charge, not the old one.
  task automatic test_restart_on_credit();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    int credit_before;
    cred_t charge0;
    restarts_before = restarts;
    resumes_before = resumes;
    credit_before = credit_restarts[0];
    charge0 = tx_charge[0];
    room_check = 1'b0;
    @(negedge clk);
    restart_req_d[0] = 1'b1;
    @(negedge clk);
    restart_req_d[0] = 1'b0;
    retrain_req_d[0] = 1'b1;
    @(negedge clk);
    retrain_req_d[0] = 1'b0;
    idle(5);
    drop_reply[1] = 1;
    phy_bounce(30);
    bring_up_outcome("bring-up on a CREDIT", 1, 0, restarts_before, resumes_before);
    check(drop_reply[1] == 0 && credit_restarts[0] == credit_before + 1 && charge0 != '0,
          $sformatf("side 0 restarted on a CREDIT with charge %0d before", charge0));
    check(tx_room[0] == model_limit[0] && tx_charge[0] == '0, $sformatf(
          "room %0d after a restart on a CREDIT, limit %0d", tx_room[0], model_limit[0]));
    room_check = 1'b1;
  endtask

  // A retrain asked for while the link is still coming up.
  task automatic test_retrain_in_init();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    restarts_before = restarts;
    resumes_before = resumes;
    room_check = 1'b0;
    phy_up = '0;
    idle(20);
    phy_up[0] = 1'b1;
    idle(10);
    check(!link_up[0] && !phy_retrain[0], "side 0 bringing up alone");
    retrain_req_d[0] = 1'b1;
    @(negedge clk);
    retrain_req_d[0] = 1'b0;
    @(negedge clk);
    check(phy_retrain[0], "retrain request during bring-up reaches the PHY");
    phy_bounce(30);
    bring_up_outcome("bring-up after a retrain during bring-up", 0, 1, restarts_before,
                     resumes_before);
    room_check = 1'b1;
  endtask

  // The transmitter takes no word for longer than the INIT resend period. The INIT owed goes
  // out in the first cycle the transmitter takes words again.
  task automatic test_init_stall();
    int restarts_before[NSIDE];
    int resumes_before [NSIDE];
    int words_before;
    restarts_before = restarts;
    resumes_before = resumes;
    room_check = 1'b0;
    phy_up = '0;
    idle(20);
    ack_hold[0] = 3 * INIT_RESEND;
    init_stall[0] = 1'b1;
    phy_up[0] = 1'b1;
    words_before = m_init_words[0];
    while (ack_hold[0] > 0) @(negedge clk);
    check(m_init_words[0] == words_before, "no INIT while the transmitter is held");
    idle(2);
    check(m_init_words[0] == words_before + 1, "INIT sent once the transmitter takes words");
    phy_up[1] = 1'b1;
    bring_up_outcome("bring-up after a held transmitter", 0, 1, restarts_before,
                     resumes_before);
    room_check = 1'b1;
  endtask

  // A START far ahead of the advertised limit, which no legal partner sends, saturates the
  // promised count. Both ports are reset afterwards, because the limit never moves back.
  task automatic test_start_ahead();
    bit saturated;
    int errors_before;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    room_check = 1'b0;
    errors_before = credit_errors;
    inject_charge = rx_model[0] + cred_t'(1000);
    inject_cells = pkt_cells_t'(1);
    inject_start = 1'b1;
    inject_pending = 1'b1;
    saturated = 1'b0;
    repeat (PROMISE_LAG + 4) begin
      @(negedge clk);
      if (promised_cells[0] == '1) saturated = 1'b1;
    end
    check(saturated, "promised cells saturate after a START far ahead");
    check(credit_errors == errors_before + 1, "ERR_CREDIT for a START beyond the limit");
    port_rst[1:0] = 2'b11;
    idle(30);
    port_rst[1:0] = 2'b00;
    wait_up("restart after a START far ahead");
    idle(FIRST_CREDIT_CYCLES);
    room_check = 1'b1;
  endtask

  // A START whose charge is behind the cells already received is reported, and R stays.
  task automatic test_start_behind();
    int errors_before;
    idle(4 * LINK_LATENCY + 2 * DEF_REFRESH_CYCLES);
    room_check = 1'b0;
    errors_before = credit_errors;
    inject_charge = rx_model[0] - cred_t'(20);
    inject_cells = pkt_cells_t'(1);
    inject_start = 1'b1;
    inject_pending = 1'b1;
    idle(PROMISE_LAG + 4);
    check(credit_errors == errors_before + 1, "ERR_CREDIT for a START behind R");
    port_rst[1:0] = 2'b11;
    idle(30);
    port_rst[1:0] = 2'b00;
    wait_up("restart after a START behind R");
    idle(FIRST_CREDIT_CYCLES);
    room_check = 1'b1;
  endtask

  string only;  // name of one test run alone

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("fc_tb seed %0d", seed);
    for (int s = 0; s < NSIDE; s++) begin
      avail_d[s] = cell_cnt_t'(BUFFER_CELLS);
      charge_cells_d[s] = '0;
      cw_type_d[s] = CW_IDLE;
      cw_body_d[s] = '0;
      start_charge_d[s] = '0;
      start_cells_d[s] = '0;
      xoff_prefix_d[s] = '0;
    end
    model_clear();
    idle(4);
    rst_n = 1'b1;

    test_init();
    test_traffic(3000, "traffic after INIT");
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "reset_pulse": begin
          test_reset_pulse();
          test_traffic(2000, "traffic after a one-cycle chip reset");
          test_reset_pulse();
          test_traffic(2000, "traffic after a second one-cycle chip reset");
        end
        default: check(1'b0, $sformatf("no test named %s", only));
      endcase
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "fc_tb failed");
      $finish;
    end
    test_full_buffer();
    test_refresh();
    test_xoff();
    test_retrain();
    test_traffic(2000, "traffic after a retrain");
    test_retrain_fail();
    test_soft_reset();
    test_traffic(2000, "traffic after a soft reset");
    test_lost_init();
    test_traffic(1000, "traffic after lost INIT words");
    test_partner_restart();
    test_traffic(1000, "traffic after a partner restart");
    test_retrain_series();
    test_ack_credit();
    test_lossy();
    test_traffic(2000, "traffic after lost control words");
    test_promised_wrap();
    test_traffic(1000, "traffic after the wrap");
    check(credit_errors == 0, $sformatf("no ERR_CREDIT, saw %0d", credit_errors));
    check(p_nonzero > p_checked / 4, $sformatf(
          "promised cells nonzero in %0d of %0d checks", p_nonzero, p_checked));
    test_bad_credit();
    test_short_refresh();
    test_refresh_off();
    test_charge_ahead();
    test_restart_request();
    test_traffic(1000, "traffic after a restart request");
    test_restart_on_credit();
    test_traffic(1000, "traffic after a restart on a CREDIT");
    test_retrain_in_init();
    test_init_stall();
    test_traffic(1000, "traffic after a held transmitter");
    test_start_ahead();
    test_traffic(1000, "traffic after a START far ahead");
    test_start_behind();
    test_traffic(1000, "traffic after a START behind R");
    $display(
        "packets %0d %0d, CREDIT words %0d %0d, CHARGE words %0d, restarts %0d %0d, resumes %0d %0d",
        packets[0], packets[1], credit_words[0], credit_words[1], charge_words, restarts[0],
        restarts[1], resumes[0], resumes[1]);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fc_tb failed");
    $finish;
  end

endmodule
