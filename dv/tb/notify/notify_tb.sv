// Unit testbench of the internal notification bus, checked against a round-robin model.
module notify_tb;
  import pc_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int QUEUE_MAX = 6;

  typedef struct packed {
    logic xon;
    prefix_t prefix;
    port_t sender;
  } event_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n = 1'b0;  // rst_n as the units see it, a cycle late
  int seed = 1;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  always @(posedge clk) unit_rst_n <= rst_n;

  // DUT
  logic [NPORT-1:0] req_valid;
  logic [NPORT-1:0] req_ready;
  event_t req_event[NPORT];

  pc_cfg_if cfg ();
  pc_notify_if req[NPORT] ();
  pc_notify_if bcast ();

  for (genvar o = 0; o < NPORT; o++) begin : g_req
    assign req[o].valid = req_valid[o];
    assign req[o].xon = req_event[o].xon;
    assign req[o].prefix = req_event[o].prefix;
    assign req[o].sender = req_event[o].sender;
    assign req_ready[o] = req[o].ready;
  end

  pc_notify u_notify (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (req),
      .bcast(bcast)
  );

  // CHECK HELPERS
  int step_failures = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failed++;
      step_failures++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic step_result(input string name);
    if (step_failures == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, step_failures);
    end
    step_failures = 0;
  endtask

  // SOURCES
  // Each output keeps its owed events in order and holds the oldest on its request until it is
  // taken, as an output queue does.
  event_t owed[NPORT][$];
  int busy_pct = 50;  // chance per cycle that a source with room adds an event
  bit hold_all = 1'b0;  // every source always owes an event
  bit sources_on = 1'b0;

  function automatic event_t random_event(int o);
    event_t ev;
    ev.xon = 1'($urandom_range(0, 1));
    ev.prefix.len = turns_t'($urandom_range(1, NTURN));
    ev.prefix.prefix = route_t'({$urandom(), $urandom()});
    ev.sender = port_t'($urandom_range(0, NPORT - 1));
    return ev;
  endfunction

  // Requests change just after the falling edge, so that a test task's own changes at that
  // edge are seen in the same cycle.
  always @(negedge clk) begin
    #1;
    for (int o = 0; o < NPORT; o++) begin
      req_valid[o] = unit_rst_n && owed[o].size() != 0;
      req_event[o] = owed[o].size() != 0 ? owed[o][0] : event_t'({$urandom(), $urandom()});
    end
  end

  // MODEL AND CHECKS
  // A request is taken in a cycle with valid and ready both high. The winner among the held and
  // the arriving requests is the first output after the last winner, counting upwards and
  // wrapping, and its event is broadcast in the next cycle. A request that loses waits in its
  // output's hold, and ready is low while the hold is full. Which output goes first after a
  // reset is left free.
  bit taken_valid = 1'b0;
  event_t taken_event;
  bit last_known = 1'b0;
  int last_winner = 0;
  int grants = 0;
  int served[NPORT];
  int waited[NPORT];  // grants to other outputs while this one requested
  int longest_wait = 0;
  int reset_cycles = 0;
  bit ready_known = 1'b0;
  bit hold_valid[NPORT];
  event_t hold_event[NPORT];
  bit first_pending = 1'b0;  // the first take after a reset, its winner not known yet
  logic [NPORT-1:0] first_request;
  event_t first_candidate[NPORT];

  function automatic int expected_winner(logic [NPORT-1:0] valid);
    for (int step = 1; step <= NPORT; step++) begin
      int o = (last_winner + step) % NPORT;
      if (valid[o]) return o;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!unit_rst_n) begin
      // The first reset edge may still show the event taken just before it.
      reset_cycles++;
      check(!bcast.valid || reset_cycles == 1 || cycle <= 2, "broadcast during reset");
      taken_valid = 1'b0;
      last_known = 1'b0;
      ready_known = 1'b0;
      first_pending = 1'b0;
      for (int o = 0; o < NPORT; o++) begin
        waited[o] = 0;
        hold_valid[o] = 1'b0;
      end
    end else begin
      automatic int winner = -1;
      automatic logic [NPORT-1:0] request = '0;
      automatic logic [NPORT-1:0] arrive = '0;
      automatic event_t candidate[NPORT];
      reset_cycles = 0;

      // broadcast of the event taken in the cycle before
      check(bcast.valid == taken_valid, $sformatf("broadcast valid %0b, expected %0b", bcast.valid,
                                                  taken_valid));
      if (first_pending) begin
        // The first winner after a reset is the requester whose event is broadcast
        automatic int first = -1;
        for (int o = 0; o < NPORT; o++) begin
          if (first_request[o] && bcast.valid && bcast.xon == first_candidate[o].xon
              && bcast.prefix == first_candidate[o].prefix
              && bcast.sender == first_candidate[o].sender)
            first = o;
        end
        check(first >= 0, $sformatf("first broadcast after reset %h/%0d from %0d matches no request",
                                    bcast.prefix.prefix, bcast.prefix.len, bcast.sender));
        if (first >= 0) begin
          last_winner = first;
          last_known = 1'b1;
          served[first]++;
          for (int o = 0; o < NPORT; o++) begin
            hold_valid[o] = first_request[o] && o != first;
            if (hold_valid[o]) waited[o]++;
          end
        end
        first_pending = 1'b0;
      end else if (bcast.valid && taken_valid) begin
        check(bcast.xon == taken_event.xon && bcast.prefix == taken_event.prefix
              && bcast.sender == taken_event.sender,
              $sformatf("broadcast %0b %h/%0d from %0d, expected %0b %h/%0d from %0d", bcast.xon,
                        bcast.prefix.prefix, bcast.prefix.len, bcast.sender, taken_event.xon,
                        taken_event.prefix.prefix, taken_event.prefix.len, taken_event.sender));
      end

      // this cycle's handshake, ready from the second cycle after reset
      for (int o = 0; o < NPORT; o++) begin
        if (ready_known) begin
          check(req_ready[o] == !hold_valid[o], $sformatf(
                "output %0d ready %0b with the hold %0s", o, req_ready[o],
                hold_valid[o] ? "full" : "empty"));
        end
        arrive[o] = req_ready[o] && req_valid[o];
        request[o] = hold_valid[o] || arrive[o];
        candidate[o] = hold_valid[o] ? hold_event[o] : (arrive[o] ? owed[o][0] : '0);
      end
      ready_known = 1'b1;

      if (request != '0 && !last_known) begin
        first_pending = 1'b1;
        first_request = request;
        for (int o = 0; o < NPORT; o++) begin
          first_candidate[o] = candidate[o];
          if (arrive[o]) hold_event[o] = owed[o][0];
          hold_valid[o] = 1'b0;
        end
        taken_valid = 1'b1;
        grants++;
      end else begin
        if (request != '0) winner = expected_winner(request);

        // waiting time in grants
        if (winner >= 0) begin
          for (int o = 0; o < NPORT; o++) begin
            if (o != winner && request[o]) begin
              waited[o]++;
              if (waited[o] > longest_wait) longest_wait = waited[o];
              check(waited[o] < NPORT, $sformatf("output %0d passed over %0d times", o, waited[o]
                    ));
            end
          end
          waited[winner] = 0;
        end

        taken_valid = winner >= 0;
        if (winner >= 0) begin
          taken_event = candidate[winner];
          last_winner = winner;
          grants++;
          served[winner]++;
        end

        for (int o = 0; o < NPORT; o++) begin
          if (arrive[o]) hold_event[o] = owed[o][0];
          hold_valid[o] = request[o] && o != winner;
        end
      end
    end

    // source updates after the handshake
    for (int o = 0; o < NPORT; o++) begin
      if (unit_rst_n && req_ready[o] && req_valid[o]) void'(owed[o].pop_front());
      if (!unit_rst_n) owed[o].delete();
      else if (sources_on && owed[o].size() < QUEUE_MAX) begin
        if (hold_all || $urandom_range(0, 99) < busy_pct) owed[o].push_back(random_event(o));
      end
    end
  end

  // TESTS
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    sources_on = 1'b0;
    hold_all = 1'b0;
    for (int guard = 0; guard < 1000; guard++) begin
      automatic int left = 0;
      for (int o = 0; o < NPORT; o++) left += owed[o].size();
      if (left == 0) break;
      idle(1);
    end
    idle(3);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // Every output owes events all the time, so each must be served once in every eight grants.
  task automatic test_all_requesting();
    int earlier[NPORT];
    for (int o = 0; o < NPORT; o++) earlier[o] = served[o];
    hold_all = 1'b1;
    sources_on = 1'b1;
    idle(8 * 40 + 2);
    for (int o = 0; o < NPORT; o++) begin
      automatic int got = served[o] - earlier[o];
      check(got >= 39 && got <= 42, $sformatf("output %0d served %0d times in 322 cycles", o, got));
    end
    drain();
    step_result("all eight outputs requesting");
  endtask

  // One output at a time, with idle cycles between, so the winner wraps after gaps.
  task automatic test_single_and_gaps();
    for (int round = 0; round < 200; round++) begin
      automatic int a = $urandom_range(0, NPORT - 1);
      automatic int b = $urandom_range(0, NPORT - 1);
      @(negedge clk);
      owed[a].push_back(random_event(a));
      if ($urandom_range(0, 1)) owed[b].push_back(random_event(b));
      idle($urandom_range(1, 4));
    end
    drain();
    step_result("single requests and idle gaps");
  endtask

  task automatic test_random(input int cycles, input int load);
    busy_pct = load;
    sources_on = 1'b1;
    idle(cycles);
    drain();
    step_result($sformatf("random requests at %0d%%", load));
  endtask

  // Reset under traffic, then requests in the first cycle after it, which is the second cycle
  // after rst_n rises.
  task automatic test_reset_mid_traffic();
    busy_pct = 60;
    sources_on = 1'b1;
    idle(150);
    @(negedge clk);
    rst_n = 1'b0;
    sources_on = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(1);
    for (int o = 0; o < NPORT; o += 3) owed[o].push_back(random_event(o));
    drain();
    step_result("reset under traffic, requests in the first cycle after");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("notify_tb seed %0d", seed);

    reset_dut(4);
    idle(2);
    test_all_requesting();
    test_single_and_gaps();
    test_random(2000, 20);
    test_random(2000, 70);
    test_reset_mid_traffic();
    test_random(1000, 40);

    $display("%0d grants, longest wait %0d grants", grants, longest_wait);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "notify_tb failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "notify_tb watchdog");
  end

endmodule
