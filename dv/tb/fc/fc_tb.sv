// Unit testbench of flow control: two ports joined by a lossy link model.
module fc_tb;
  import pc_pkg::*;

  localparam int NSIDE = 2;
  localparam int LINK_LATENCY = 24;
  localparam int BUFFER_CELLS = 256;
  localparam int UP_TIMEOUT = 3000;
  localparam int WATCHDOG_CYCLES = 400000;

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
  int   seed = 1;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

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
    assign link[s].charge_valid = charge_valid_d[s];
    assign link[s].charge_cells = charge_cells_d[s];
    assign link[s].cw_ack = cw_ack_d[s];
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
  prefix_t xoff_sent[$];
  bit xoff_sent_xon[$];
  int xoff_received = 0;
  int xoff_mismatch = 0;
  bit inject_pending = 1'b0;  // a made-up word for side 0, delivered ahead of the wire
  cw_type_e inject_type;
  logic [CW_BODY_W-1:0] inject_body;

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
      model_charge[s] = '0;
      last_credit_sent[s] = '0;
      last_credit_cycle[s] = 0;
      max_credit_interval[s] = 0;
      credit_words[s] = 0;
      packets[s] = 0;
      restarts[s] = 0;
      resumes[s] = 0;
      retrain_errors[s] = 0;
      retrain_fails[s] = 0;
    end
  endtask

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
    if (rst_n) begin
      for (int s = 0; s < NSIDE; s++) begin
        int peer;
        peer = 1 - s;

        // effects of the edge just taken
        if (seq_restart[s]) restarts[s]++;
        if (resume[s]) resumes[s]++;
        if (err_ev[s].valid) begin
          if (err_ev[s].code == ERR_CREDIT) credit_errors++;
          if (err_ev[s].code == ERR_RETRAIN) retrain_errors[s]++;
          if (err_ev[s].code == ERR_RETRAIN_FAIL) retrain_fails[s]++;
        end
        if (seq_restart[s]) begin
          model_charge[s] = '0;
          model_limit[s] = '0;
          synced[s] = 1'b0;
        end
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
        if (xoff_ack[s]) begin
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
        avail_d[s] = (occupied[s] + reserved[s] >= BUFFER_CELLS) ? '0 :
            cell_cnt_t'(BUFFER_CELLS - occupied[s] - reserved[s]);
        check(occupied[s] <= BUFFER_CELLS, $sformatf("side %0d buffer overrun", s));

        // transmitter: one word a cycle, control words first
        cw_ack_d[s] = 1'b0;
        charge_valid_d[s] = 1'b0;
        if (!phy_up[s]) begin
        end else if (cw_req[s] && $urandom_range(99) < ack_pct) begin
          flight_t f;
          cw_ack_d[s] = 1'b1;
          f.due = cycle + LINK_LATENCY;
          f.is_start = 1'b0;
          f.cw_type = cw_type_q[s];
          f.body = cw_body_q[s];
          if (f.cw_type == CW_CREDIT) begin
            if (last_credit_cycle[s] != 0 && cycle - last_credit_cycle[s] > max_credit_interval[s])
              max_credit_interval[s] = cycle - last_credit_cycle[s];
            check(!ahead(last_credit_sent[s], f.body[15:0]) || restarts[s] > 0, $sformatf(
                  "side %0d CREDIT moved back", s));
            last_credit_sent[s]  = f.body[15:0];
            last_credit_cycle[s] = cycle;
          end
          if ($urandom_range(99) >= drop_pct) flight[s].push_back(f);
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
      end

      // deliveries, one word a cycle each way
      for (int s = 0; s < NSIDE; s++) begin
        int peer;
        peer = 1 - s;
        cw_valid_d[peer] = 1'b0;
        start_valid_d[peer] = 1'b0;
        if (!phy_up[s] || !phy_up[peer]) flight[s].delete();
        if (peer == 0 && inject_pending) begin
          inject_pending   = 1'b0;
          cw_valid_d[peer] = 1'b1;
          cw_type_d[peer]  = inject_type;
          cw_body_d[peer]  = inject_body;
        end else if (flight[s].size() > 0 && flight[s][0].due <= cycle) begin
          flight_t f;
          f = flight[s].pop_front();
          if (f.is_start) begin
            if (link_up[peer]) begin
              start_valid_d[peer]  = 1'b1;
              start_charge_d[peer] = f.charge;
              start_cells_d[peer]  = f.cells;
              occupied[peer] += int'(f.cells);
              held_packets[peer].push_back(int'(f.cells));
            end
          end else begin
            cw_valid_d[peer] = 1'b1;
            cw_type_d[peer]  = f.cw_type;
            cw_body_d[peer]  = f.body;
            if (link_up[peer] && (f.cw_type == CW_CREDIT ||
                                  (f.cw_type == CW_ACK && f.body[BODY_CRVALID_BIT]))) begin
              if (ahead(f.body[15:0], model_limit[peer])) model_limit[peer] = f.body[15:0];
              synced[peer] = 1'b1;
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
      for (int s = 0; s < NSIDE; s++) avail_d[s] = cell_cnt_t'(BUFFER_CELLS);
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
    check(tx_room[0] == 16'(DEF_CREDIT_WINDOW) && tx_room[1] == 16'(DEF_CREDIT_WINDOW), $sformatf(
          "first CREDIT gives the window, %0d %0d", tx_room[0], tx_room[1]));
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
      last_credit_cycle[s]   = 0;
    end
    idle(2000);
    for (int s = 0; s < NSIDE; s++) begin
      check(
          max_credit_interval[s] >= DEF_REFRESH_CYCLES - 8 &&
                max_credit_interval[s] <= DEF_REFRESH_CYCLES + 8,
          $sformatf("side %0d idle CREDIT interval %0d", s, max_credit_interval[s]));
    end
    free_pct = 10;
  endtask

  task automatic test_xoff();
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      xoff_req_d[0] = 1'b1;
      xoff_xon_d[0] = 1'($urandom);
      xoff_prefix_d[0] = '{len: 4'(1 + $urandom_range(9)), prefix: 30'($urandom)};
      while (!xoff_ack[0]) @(negedge clk);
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
    idle(4 * LINK_LATENCY);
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
    test_full_buffer();
    test_refresh();
    test_xoff();
    test_retrain();
    test_traffic(2000, "traffic after a retrain");
    test_retrain_fail();
    test_soft_reset();
    test_traffic(2000, "traffic after a soft reset");
    test_lossy();
    test_traffic(2000, "traffic after lost control words");
    check(credit_errors == 0, $sformatf("no ERR_CREDIT, saw %0d", credit_errors));
    test_bad_credit();
    $display("packets %0d %0d, CREDIT words %0d %0d, restarts %0d %0d, resumes %0d %0d",
             packets[0], packets[1], credit_words[0], credit_words[1], restarts[0], restarts[1],
             resumes[0], resumes[1]);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fc_tb failed");
    $finish;
  end

endmodule
