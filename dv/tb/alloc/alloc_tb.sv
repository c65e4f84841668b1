// Unit testbench of pc_alloc against models of the queue units and the crossbar.
module alloc_tb;
  import pc_pkg::*;

  localparam int NQ = NIQ;
  localparam int MAX_CYCLES = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cyc = 0;

  always #5 clk = !clk;

  // INTERFACES AND DUT
  pc_cfg_if cfg ();
  pc_req_if req[NPORT] ();
  pc_room_if room[NPORT] ();
  pc_conn_if conn ();
  pc_err_if err ();

  pc_alloc u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (req),
      .room (room),
      .conn (conn),
      .err  (err)
  );

  // DRIVEN VALUES
  logic [NPORT-1:0][NQ-1:0] head_valid;
  logic [NPORT-1:0][NQ-1:0] head_eligible;
  port_t [NPORT-1:0][NQ-1:0] head_out;
  route_t [NPORT-1:0][NQ-1:0] head_route;
  plen_t [NPORT-1:0][NQ-1:0] head_len;
  logic [NPORT-1:0] xfer_done;
  logic [NPORT-1:0][NSAQ-1:0] cam_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry;
  logic [NPORT-1:0] cam_change;
  logic [NPORT-1:0] free_valid;
  oq_t [NPORT-1:0] free_q;
  pkt_cells_t [NPORT-1:0] free_cells;
  logic [NPORT-1:0] port_fence;
  logic [NPORT-1:0] port_rst;
  logic [NPORT-1:0] buffer_ready;  // the output buffer model has rebuilt its free list
  logic [NPORT-1:0] ready_off;  // knob: output not ready outside a reset
  logic [NPORT-1:0] out_ready;

  assign out_ready = buffer_ready & ~port_rst & ~ready_off;

  // The allocator decides its grants on the port state and the CAM of the cycle before.
  logic [NPORT-1:0] port_fence_last = '0;
  logic [NPORT-1:0] port_rst_last = '0;
  logic [NPORT-1:0] out_ready_last = '0;
  logic [NPORT-1:0][NSAQ-1:0] cam_valid_last = '0;
  prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry_last = '0;

  // OBSERVED VALUES
  logic [NPORT-1:0] in_grant;
  logic [NPORT-1:0] in_discard;
  iq_t [NPORT-1:0] in_grant_q;
  logic [NPORT-1:0][NQ-1:0] busy;
  logic [NPORT-1:0] out_grant;
  oq_t [NPORT-1:0] out_grant_q;
  port_t [NPORT-1:0] out_grant_src;
  pkt_cells_t [NPORT-1:0] out_grant_cells;
  logic [NPORT-1:0] last_out_grant = '0;  // the crossbar takes grants a cycle late
  oq_t [NPORT-1:0] last_out_grant_q = '0;
  port_t [NPORT-1:0] last_out_grant_src = '0;

  for (genvar p = 0; p < NPORT; p++) begin : g_if
    assign req[p].head_valid = head_valid[p];
    assign req[p].head_eligible = head_eligible[p];
    assign req[p].head_out = head_out[p];
    assign req[p].head_route = head_route[p];
    assign req[p].head_len = head_len[p];
    assign req[p].xfer_done = xfer_done[p];
    assign in_grant[p] = req[p].grant_valid;
    assign in_discard[p] = req[p].grant_discard;
    assign busy[p] = req[p].head_busy;
    assign in_grant_q[p] = req[p].grant_q;

    assign room[p].ready = out_ready[p];
    assign room[p].cam_valid = cam_valid[p];
    assign room[p].cam_entry = cam_entry[p];
    assign room[p].cam_change = cam_change[p];
    assign room[p].free_valid = free_valid[p];
    assign room[p].free_q = free_q[p];
    assign room[p].free_cells = free_cells[p];
    assign out_grant[p] = room[p].grant_valid;
    assign out_grant_q[p] = room[p].grant_q;
    assign out_grant_src[p] = room[p].grant_src;
    assign out_grant_cells[p] = room[p].grant_cells;
  end

  assign cfg.iso_en = 1'b1;
  assign cfg.xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
  assign cfg.xon_cells = cell_cnt_t'(DEF_XON_CELLS);
  assign cfg.out_xoff_cells = cell_cnt_t'(DEF_OUT_XOFF_CELLS);
  assign cfg.out_xon_cells = cell_cnt_t'(DEF_OUT_XON_CELLS);
  assign cfg.credit_window = 8'(DEF_CREDIT_WINDOW);
  assign cfg.refresh_cycles = 16'(DEF_REFRESH_CYCLES);
  assign cfg.ack_timeout = 16'(DEF_ACK_TIMEOUT);
  assign cfg.hol_timeout = 16'(DEF_HOL_TIMEOUT);
  assign cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
  assign cfg.port_fence = port_fence;
  assign cfg.port_rst = port_rst;

  // RESULTS
  int passed = 0;
  int failed = 0;
  int errors = 0;  // model check failures inside the current test

  // WATCHDOG
  always @(posedge clk) begin
    if (cyc > MAX_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cyc);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cyc, text);
  endfunction

  task automatic check(string name, bit ok, string detail);
    if (ok) begin
      passed++;
      $display("PASS %s: %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endtask

  // REFERENCE OUTPUT LOOKUP
  function automatic oq_t ref_lookup(int o, route_t route, bit last = 1'b0);
    int best = -1;
    int best_turns = 0;
    for (int k = 0; k < NSAQ; k++) begin
      route_t mask = '0;
      prefix_t entry = last ? cam_entry_last[o][k] : cam_entry[o][k];
      bit valid = last ? cam_valid_last[o][k] : cam_valid[o][k];
      int turns = int'(entry.len);
      for (int b = 0; b < 3 * turns && b < ROUTE_W; b++) mask[b] = 1'b1;
      if (valid && turns > 0 && (route & mask) == entry.prefix && turns > best_turns) begin
        best = k;
        best_turns = turns;
      end
    end
    return (best < 0) ? oq_t'(0) : oq_t'(best + 1);
  endfunction

  function automatic int allowance(int q);
    return (q == 0) ? OUT_NQ_ALLOW_CELLS : OUT_SAQ_ALLOW_CELLS;
  endfunction

  function automatic int cells(int len);
    return (len + CELL_WORDS - 1) / CELL_WORDS;
  endfunction

  // MODEL STATE
  typedef struct {
    int id;
    int out;
    route_t route;
    int len;
    int visible;  // first cycle presented, -1 before
  } packet_t;

  typedef struct {
    int src;
    int out;
    int oq;
    int cells;
    int beats_left;
    int ready_at;
    bit cancelled;
  } transfer_t;

  typedef struct {
    int oq;
    int cells;
    int free_at;
  } stored_t;

  packet_t queue[NPORT][NQ][$];
  transfer_t transfer[int];
  int input_xfers[NPORT][$];  // transfer ids in grant order
  int output_xfers[NPORT][$];
  stored_t stored[NPORT][$];
  int done_owed[NPORT];
  int conn_done_at[NPORT][$];
  int next_id = 0;

  bit discard_wanted[NPORT][NQ];  // the queue unit means to drop its head
  bit eligible_last[NPORT][NQ];  // eligibility shown in the cycle before
  bit busy_last[NPORT][NQ];
  bit head_valid_last[NPORT][NQ];

  int admitted[NPORT][NOQ];
  int output_pending[NPORT];
  int input_pending[NPORT];

  // KNOBS
  int xfer_latency = 2;
  int drain_delay = 1;
  bit out_stall[NPORT][NOQ];
  bit eligible_knob[NPORT][NQ];
  bit feed_on[NPORT][NQ];
  int feed_out[NPORT][NQ];
  int feed_len_lo = 1;
  int feed_len_hi = 2;
  route_t feed_route[NPORT][NQ];
  bit feed_random_route = 1'b0;
  int feed_match_pct = 50;
  route_t feed_match_prefix = '0;
  int feed_match_turns = 1;
  int drop_permille = 0;  // heads discarded by the queue unit, as on a timeout
  int flicker_pct = 0;  // heads shown not eligible, as on Xoff

  // METRICS
  int grants_in[NPORT];
  int grants_q[NPORT][NQ];
  int grants_out[NPORT];
  int beats_in[NPORT];
  int wait_max[NPORT];
  longint wait_sum[NPORT];
  int latency_last;
  int cancel_window_grants;  // grants within a cycle of a CAM change at their output
  int cam_change_cycle[NPORT];
  int discarded;
  int fenced_grants;  // grants shown as discards
  int rule_drops;  // heads dropped by the queue unit under the busy rule
  int rebuild_left[NPORT];
  int ready_cycles;  // cycles in which some output was not ready outside a reset

  task automatic clear_metrics();
    for (int i = 0; i < NPORT; i++) begin
      grants_in[i]  = 0;
      grants_out[i] = 0;
      beats_in[i]   = 0;
      wait_max[i]   = 0;
      wait_sum[i]   = 0;
      for (int q = 0; q < NQ; q++) grants_q[i][q] = 0;
    end
    cancel_window_grants = 0;
  endtask

  task automatic add_packet(int i, int q, int out, route_t route, int len);
    packet_t p;
    p.id = next_id++;
    p.out = out;
    p.route = route;
    p.len = len;
    p.visible = -1;
    queue[i][q].push_back(p);
  endtask

  function automatic route_t feed_route_of(int i, int q);
    route_t route;
    if (!feed_random_route) return feed_route[i][q];
    route = route_t'({$urandom, $urandom});
    if (($urandom % 100) < feed_match_pct) begin
      route_t mask = '0;
      for (int b = 0; b < 3 * feed_match_turns; b++) mask[b] = 1'b1;
      route = (route & ~mask) | feed_match_prefix;
    end
    return route;
  endfunction

  // MODEL STEP, ONE CALL PER CYCLE
  // Runs at each rising edge on the values of the cycle that just ended, then drives the next.
  task automatic model_step();
    bit [NPORT-1:0] next_xfer_done;
    bit [NPORT-1:0] next_done;
    bit [NPORT-1:0] next_free;
    bit [NPORT-1:0] moved;
    oq_t next_free_q[NPORT];
    pkt_cells_t next_free_cells[NPORT];

    next_xfer_done = '0;
    next_done = '0;
    next_free = '0;

    // Frees presented in the cycle
    for (int o = 0; o < NPORT; o++) begin
      if (free_valid[o]) admitted[o][free_q[o]] -= int'(free_cells[o]);
      if (conn.done[o]) output_pending[o]--;
    end
    for (int i = 0; i < NPORT; i++) if (xfer_done[i]) input_pending[i]--;

    // Crossbar moves in the cycle, at most one beat per input and per output
    moved = '0;
    for (int o = 0; o < NPORT; o++) begin
      int id;
      if (output_xfers[o].size() == 0) continue;
      id = output_xfers[o][0];
      if (transfer[id].cancelled) begin
        void'(output_xfers[o].pop_front());
        conn_done_at[o].push_back(cyc + 1);
        stored[o].push_back('{transfer[id].oq, transfer[id].cells, cyc + 1});
        transfer.delete(id);
      end else begin
        int src = transfer[id].src;
        if (input_xfers[src].size() != 0 && input_xfers[src][0] == id && !moved[src]
            && transfer[id].ready_at <= int'(cyc) && !port_rst[src]) begin
          moved[src] = 1'b1;
          beats_in[src]++;
          transfer[id].beats_left--;
          if (transfer[id].beats_left == 0) begin
            void'(output_xfers[o].pop_front());
            void'(input_xfers[src].pop_front());
            done_owed[src]++;
            conn_done_at[o].push_back(cyc + 1);
            stored[o].push_back('{transfer[id].oq, transfer[id].cells, cyc + 1 + drain_delay});
            transfer.delete(id);
          end
        end
      end
    end

    // Busy heads, as the queue unit sees them
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        if (busy[i][q] && !busy_last[i][q] && !(eligible_last[i][q] && head_valid_last[i][q]))
          error($sformatf("input %0d queue %0d busy without an eligible head before", i, q));
      end
      if (in_grant[i] && !(busy[i][in_grant_q[i]] && busy_last[i][in_grant_q[i]]))
        error($sformatf(
              "input %0d queue %0d granted without being busy for two cycles", i, in_grant_q[i]));
      if (in_discard[i] && !in_grant[i]) error($sformatf("input %0d discard without grant", i));
    end

    // Grants in the cycle
    for (int i = 0; i < NPORT; i++) begin
      int hits = 0;
      for (int o = 0; o < NPORT; o++) if (out_grant[o] && int'(out_grant_src[o]) == i) hits++;
      if (hits > 1) error($sformatf("input %0d granted to %0d outputs", i, hits));
      if (in_grant[i] && !in_discard[i] && hits == 0)
        error($sformatf("input %0d granted with no output", i));
      if (in_discard[i] && hits != 0) error($sformatf("input %0d discard also granted", i));
    end

    // Grants shown as discards take the head and leave no count behind
    for (int i = 0; i < NPORT; i++) begin
      int q = int'(in_grant_q[i]);
      if (!in_grant[i] || !in_discard[i]) continue;
      if (!head_valid[i][q] || queue[i][q].size() == 0) begin
        error($sformatf("input %0d queue %0d discard without a head", i, q));
        continue;
      end
      if (!port_fence_last[queue[i][q][0].out])
        error($sformatf(
              "input %0d queue %0d discard, output %0d not fenced", i, q, queue[i][q][0].out));
      if (port_fence_last[i] || port_rst_last[i])
        error($sformatf("input %0d discard while blocked", i));
      void'(queue[i][q].pop_front());
      discard_wanted[i][q] = 1'b0;
      discarded++;
      fenced_grants++;
    end
    for (int o = 0; o < NPORT; o++) begin
      int i;
      int q;
      packet_t p;
      int oq;
      transfer_t t;
      if (conn.grant_valid[o] != last_out_grant[o] || (last_out_grant[o]
          && (conn.grant_src[o] != last_out_grant_src[o]
              || conn.grant_oq[o] != last_out_grant_q[o])))
        error($sformatf("output %0d crossbar grant differs from last cycle's room grant", o));
      last_out_grant[o] = out_grant[o];
      last_out_grant_src[o] = out_grant_src[o];
      last_out_grant_q[o] = out_grant_q[o];
      if (!out_grant[o]) continue;
      i = int'(out_grant_src[o]);
      q = int'(in_grant_q[i]);
      if (!in_grant[i]) begin
        error($sformatf("output %0d granted input %0d, input not told", o, i));
        continue;
      end
      if (port_fence_last[o] || port_rst_last[o] || port_fence_last[i] || port_rst_last[i])
        error($sformatf("grant %0d->%0d with a fenced or reset port", i, o));
      if (!out_ready_last[o])
        error($sformatf("grant %0d->%0d into an output that was not ready", i, o));
      if (!head_valid[i][q] || queue[i][q].size() == 0) begin
        error($sformatf("input %0d queue %0d granted without a head", i, q));
        continue;
      end
      p = queue[i][q].pop_front();
      discard_wanted[i][q] = 1'b0;
      oq = int'(ref_lookup(o, p.route, 1'b1));
      if (p.out != o) error($sformatf("packet %0d for output %0d granted to %0d", p.id, p.out, o));
      if (int'(out_grant_q[o]) != oq)
        error($sformatf("packet %0d output queue %0d, CAM gives %0d", p.id, out_grant_q[o], oq));
      if (int'(out_grant_cells[o]) != cells(p.len))
        error($sformatf("packet %0d cells %0d, length %0d", p.id, out_grant_cells[o], p.len));
      if (admitted[o][oq] + cells(p.len) > allowance(oq))
        error($sformatf(
              "output %0d queue %0d over its allowance: %0d + %0d",
              o,
              oq,
              admitted[o][oq],
              cells(
                  p.len
              )
              ));
      if (output_pending[o] >= XBAR_PEND) error($sformatf("output %0d pending over limit", o));
      if (input_pending[i] >= XFER_PEND) error($sformatf("input %0d pending over limit", i));
      if (int'(cyc) - cam_change_cycle[o] <= 1) cancel_window_grants++;
      admitted[o][oq] += cells(p.len);
      output_pending[o]++;
      input_pending[i]++;
      grants_in[i]++;
      grants_out[o]++;
      grants_q[i][q]++;
      latency_last = int'(cyc) - p.visible + 1;
      if (int'(cyc) - p.visible > wait_max[i]) wait_max[i] = int'(cyc) - p.visible;
      wait_sum[i] += longint'(int'(cyc) - p.visible);
      t.src = i;
      t.out = o;
      t.oq = oq;
      t.cells = cells(p.len);
      t.beats_left = 1 + (p.len + 1) / 2;
      t.ready_at = int'(cyc) + xfer_latency;
      t.cancelled = 1'b0;
      transfer[p.id] = t;
      input_xfers[i].push_back(p.id);
      output_xfers[o].push_back(p.id);
    end

    // Port reset at an input cancels its queues and transfers
    for (int i = 0; i < NPORT; i++) begin
      if (!port_rst[i]) continue;
      for (int q = 0; q < NQ; q++) begin
        discarded += queue[i][q].size();
        queue[i][q].delete();
        discard_wanted[i][q] = 1'b0;
      end
      for (int k = 0; k < input_xfers[i].size(); k++) begin
        transfer[input_xfers[i][k]].cancelled = 1'b1;
        done_owed[i]++;
      end
      input_xfers[i].delete();
    end

    // Heads the queue unit means to drop: for a fenced port, or at random as on a timeout.
    // A head is dropped only when it is not busy and was shown ineligible in this cycle and
    // the one before. A head granted in this cycle is gone already.
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        bit granted_now = in_grant[i] && int'(in_grant_q[i]) == q;
        if (queue[i][q].size() == 0 || !head_valid[i][q]) continue;
        if (port_fence[queue[i][q][0].out] || port_fence[i]
            || int'($urandom % 1000) < drop_permille)
          discard_wanted[i][q] = 1'b1;
        if (discard_wanted[i][q] && !granted_now && !busy[i][q] && !head_eligible[i][q]
            && !eligible_last[i][q]) begin
          void'(queue[i][q].pop_front());
          discard_wanted[i][q] = 1'b0;
          discarded++;
          rule_drops++;
        end
      end
    end

    // Feeders
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        while (feed_on[i][q] && !port_rst[i] && !port_fence[i] && queue[i][q].size() < 4) begin
          int len = feed_len_lo + int'($urandom % (feed_len_hi - feed_len_lo + 1));
          add_packet(i, q, feed_out[i][q], feed_route_of(i, q), len);
        end
      end
    end

    // Transfer completions towards the inputs and the allocator
    for (int i = 0; i < NPORT; i++) begin
      if (done_owed[i] > 0) begin
        next_xfer_done[i] = 1'b1;
        done_owed[i]--;
      end
    end
    for (int o = 0; o < NPORT; o++) begin
      if (conn_done_at[o].size() != 0 && conn_done_at[o][0] <= int'(cyc) + 1) begin
        void'(conn_done_at[o].pop_front());
        next_done[o] = 1'b1;
      end
    end

    // Output drain, one free per cycle, and an output in reset discards all it holds
    for (int o = 0; o < NPORT; o++) begin
      for (int k = 0; k < stored[o].size(); k++) begin
        if (port_rst[o] || (!out_stall[o][stored[o][k].oq]
            && stored[o][k].free_at <= int'(cyc) + 1)) begin
          next_free[o] = 1'b1;
          next_free_q[o] = oq_t'(stored[o][k].oq);
          next_free_cells[o] = pkt_cells_t'(stored[o][k].cells);
          stored[o].delete(k);
          break;
        end
      end
    end

    // Drive the next cycle
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        bit present = queue[i][q].size() != 0;
        eligible_last[i][q] = head_eligible[i][q];
        head_valid_last[i][q] = head_valid[i][q];
        busy_last[i][q] = busy[i][q];
        head_valid[i][q] <= present;
        head_eligible[i][q] <= eligible_knob[i][q] && !discard_wanted[i][q]
            && int'($urandom % 100) >= flicker_pct;
        if (present) begin
          if (queue[i][q][0].visible < 0) queue[i][q][0].visible = int'(cyc) + 1;
          head_out[i][q]   <= port_t'(queue[i][q][0].out);
          head_route[i][q] <= queue[i][q][0].route;
          head_len[i][q]   <= plen_t'(queue[i][q][0].len);
        end else begin
          head_out[i][q]   <= port_t'($urandom);
          head_route[i][q] <= route_t'($urandom);
          head_len[i][q]   <= plen_t'($urandom);
        end
      end
    end
    // Output buffers rebuild for a few cycles after a reset
    for (int o = 0; o < NPORT; o++) begin
      if (!out_ready[o] && !port_rst[o] && buffer_ready[o]) ready_cycles++;
      if (port_rst[o]) begin
        rebuild_left[o] = 4 + int'($urandom % 24);
        buffer_ready[o] <= 1'b0;
      end else if (rebuild_left[o] > 0) begin
        rebuild_left[o]--;
        buffer_ready[o] <= 1'b0;
      end else begin
        buffer_ready[o] <= 1'b1;
      end
    end

    port_fence_last = port_fence;
    port_rst_last   = port_rst;
    out_ready_last  = out_ready;
    cam_valid_last  = cam_valid;
    cam_entry_last  = cam_entry;

    xfer_done  <= next_xfer_done;
    free_valid <= next_free;
    for (int o = 0; o < NPORT; o++) begin
      free_q[o] <= next_free[o] ? next_free_q[o] : oq_t'($urandom);
      free_cells[o] <= next_free[o] ? next_free_cells[o] : pkt_cells_t'($urandom);
    end
    conn.done <= next_done;
  endtask

  // The eligible flag is sampled with the head, so a head visible but not eligible still waits.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < NPORT; o++) rebuild_left[o] = 4 + int'($urandom % 24);
      buffer_ready <= '0;
      head_valid <= '0;
      head_eligible <= '0;
      xfer_done <= '0;
      free_valid <= '0;
      conn.done <= '0;
    end else begin
      model_step();
    end
    cyc <= cyc + 1;
  end

  // TEST HELPERS
  task automatic model_clear();
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        queue[i][q].delete();
        feed_on[i][q] = 1'b0;
        feed_out[i][q] = q % NPORT;
        feed_route[i][q] = '0;
        eligible_knob[i][q] = 1'b1;
        discard_wanted[i][q] = 1'b0;
      end
      input_xfers[i].delete();
      output_xfers[i].delete();
      stored[i].delete();
      conn_done_at[i].delete();
      done_owed[i] = 0;
      admitted[i] = '{default: 0};
      output_pending[i] = 0;
      input_pending[i] = 0;
      cam_change_cycle[i] = -10;
      for (int q = 0; q < NOQ; q++) out_stall[i][q] = 1'b0;
    end
    transfer.delete();
    feed_random_route = 1'b0;
    drop_permille = 0;
    flicker_pct = 0;
    feed_len_lo = 1;
    feed_len_hi = 2;
    drain_delay = 1;
    xfer_latency = 2;
    discarded = 0;
    fenced_grants = 0;
    rule_drops = 0;
    clear_metrics();
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    port_fence = '0;
    port_rst = '0;
    ready_off = '0;
    cam_valid = '0;
    cam_entry = '0;
    cam_change = '0;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // the output buffers rebuild their free lists before the first grant
    while (out_ready != '1) @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Writes a CAM entry and pulses cam_change, either with the new entry or, with cam_early set,
  // one cycle before it, since the queue unit may flag a change in the cycle of its write.
  bit cam_early = 1'b0;

  task automatic set_cam(int o, int k, bit valid, route_t prefix, int turns);
    cam_change[o] = 1'b1;
    cam_change_cycle[o] = int'(cyc);
    if (cam_early) begin
      @(negedge clk);
      cam_change[o] = 1'b0;
    end
    cam_valid[o][k] = valid;
    cam_entry[o][k].prefix = prefix;
    cam_entry[o][k].len = turns_t'(turns);
    @(negedge clk);
    cam_change[o] = 1'b0;
  endtask

  function automatic bit model_idle();
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) if (queue[i][q].size() != 0) return 1'b0;
      if (input_xfers[i].size() != 0 || output_xfers[i].size() != 0) return 1'b0;
      if (stored[i].size() != 0 || done_owed[i] != 0 || conn_done_at[i].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stops the feeders, lets every output drain and waits until all packets have left.
  task automatic drain(string name, int limit);
    int waited = 0;
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) feed_on[i][q] = 1'b0;
      for (int q = 0; q < NOQ; q++) out_stall[i][q] = 1'b0;
    end
    while (!model_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    run(4);
    begin
      bit counts_zero = 1'b1;
      for (int o = 0; o < NPORT; o++) begin
        for (int q = 0; q < NOQ; q++) if (admitted[o][q] != 0) counts_zero = 1'b0;
        if (output_pending[o] != 0 || input_pending[o] != 0) counts_zero = 1'b0;
      end
      check({name, " drain"}, model_idle() && counts_zero && errors == 0, $sformatf(
            "idle after %0d cycles, %0d model errors", waited, errors));
    end
    errors = 0;
  endtask

  function automatic string rate(int count, int cycles);
    return $sformatf("%0.3f", real'(count) / real'(cycles));
  endfunction

  // TESTS
  task automatic test_idle_latency();
    int worst = 0;
    reset_dut();
    for (int n = 0; n < 16; n++) begin
      int i = n % NPORT;
      int q = (n * 5) % NQ;
      int o = (q < NDQ) ? q : int'($urandom % NPORT);
      add_packet(i, q, o, route_t'($urandom), 1 + int'($urandom % MAX_PLEN));
      latency_last = 0;
      run(20);
      if (latency_last > worst) worst = latency_last;
      if (latency_last == 0) worst = 99;
    end
    check("idle_latency", worst <= 4 && worst > 0, $sformatf(
          "head_valid to grant %0d cycles, counting both (budget 4)", worst));
    drain("idle_latency", 200);
  endtask

  task automatic test_min_single_queue();
    int window = 4000;
    int worst_grants = window;
    int worst_beats = window;
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][i]  = 1'b1;
      feed_out[i][i] = i;
    end
    feed_len_lo = 1;
    feed_len_hi = 2;
    run(100);
    clear_metrics();
    run(window);
    for (int i = 0; i < NPORT; i++) begin
      if (grants_in[i] < worst_grants) worst_grants = grants_in[i];
      if (beats_in[i] < worst_beats) worst_beats = beats_in[i];
    end
    check("min_single_queue_rate", worst_grants >= window / 2 - 2, $sformatf(
          "worst input %s grants per cycle (need 0.5)", rate(worst_grants, window)));
    check("min_single_queue_busy", worst_beats >= window - 8, $sformatf(
          "worst input crossbar busy %s", rate(worst_beats, window)));
    drain("min_single_queue", 2000);
  endtask

  task automatic test_min_many_queues();
    int window = 4000;
    int lo = window;
    int hi = 0;
    int worst_grants = window;
    reset_dut();
    // input 0 alone, all twelve queues, no output shared with another input
    for (int q = 0; q < NQ; q++) begin
      feed_on[0][q]  = 1'b1;
      feed_out[0][q] = q % NPORT;
    end
    run(100);
    clear_metrics();
    run(window);
    for (int q = 0; q < NQ; q++) begin
      if (grants_q[0][q] < lo) lo = grants_q[0][q];
      if (grants_q[0][q] > hi) hi = grants_q[0][q];
    end
    check("min_many_queues_rate", grants_in[0] >= window / 2 - 2, $sformatf(
          "input 0 over 12 queues %s grants per cycle", rate(grants_in[0], window)));
    check("min_many_queues_share", lo > 0 && real'(hi) <= 1.25 * real'(lo), $sformatf(
          "grants per queue from %0d to %0d", lo, hi));
    drain("min_many_queues_single", 2000);

    // every input, five queues each towards its own output
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][i]  = 1'b1;
      feed_out[i][i] = i;
      for (int q = NDQ; q < NQ; q++) begin
        feed_on[i][q]  = 1'b1;
        feed_out[i][q] = i;
      end
    end
    run(100);
    clear_metrics();
    run(window);
    for (int i = 0; i < NPORT; i++) if (grants_in[i] < worst_grants) worst_grants = grants_in[i];
    check("min_many_queues_all_inputs", worst_grants >= window / 2 - 2, $sformatf(
          "worst input %s grants per cycle", rate(worst_grants, window)));
    drain("min_many_queues_all", 2000);
  endtask

  task automatic test_max_packets();
    int window = 6000;
    int worst_beats = window;
    int worst_grants = window;
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][i]  = 1'b1;
      feed_out[i][i] = i;
    end
    feed_len_lo = MAX_PLEN;
    feed_len_hi = MAX_PLEN;
    run(200);
    clear_metrics();
    run(window);
    for (int i = 0; i < NPORT; i++) begin
      if (beats_in[i] < worst_beats) worst_beats = beats_in[i];
      if (grants_in[i] < worst_grants) worst_grants = grants_in[i];
    end
    check("max_packets_busy", worst_beats >= window - 17, $sformatf(
          "worst input crossbar busy %s, %0d packets", rate(worst_beats, window), worst_grants));
    drain("max_packets", 4000);

    // mixed lengths from one queue, back to back
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][i]  = 1'b1;
      feed_out[i][i] = i;
    end
    feed_len_lo = 1;
    feed_len_hi = MAX_PLEN;
    run(200);
    clear_metrics();
    run(window);
    worst_beats = window;
    for (int i = 0; i < NPORT; i++) if (beats_in[i] < worst_beats) worst_beats = beats_in[i];
    check("mixed_packets_busy", worst_beats >= window - 17, $sformatf(
          "worst input crossbar busy %s", rate(worst_beats, window)));
    drain("mixed_packets", 4000);
  endtask

  task automatic test_fairness(int len, int bound);
    int window = 8000;
    int lo = window;
    int hi = 0;
    int longest_wait = 0;
    string name = $sformatf("fairness_len%0d", len);
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][0]  = 1'b1;
      feed_out[i][0] = 0;
    end
    feed_len_lo = len;
    feed_len_hi = len;
    run(200);
    clear_metrics();
    run(window);
    for (int i = 0; i < NPORT; i++) begin
      if (grants_in[i] < lo) lo = grants_in[i];
      if (grants_in[i] > hi) hi = grants_in[i];
      if (wait_max[i] > longest_wait) longest_wait = wait_max[i];
    end
    check({name, "_share"}, lo > 0 && real'(hi) <= 1.1 * real'(lo), $sformatf(
          "grants per input from %0d to %0d, output 0 takes %0d", lo, hi, grants_out[0]));
    check({name, "_wait"}, longest_wait <= bound, $sformatf(
          "longest wait of a head %0d cycles (bound %0d)", longest_wait, bound));
    drain(name, 4000);
  endtask

  task automatic test_allowance();
    int total;
    bit none_fits;
    reset_dut();
    // one-cell packets into a stalled normal queue must fill it exactly
    out_stall[1][0] = 1'b1;
    feed_on[0][1] = 1'b1;
    feed_out[0][1] = 1;
    feed_len_lo = 1;
    feed_len_hi = 4;
    run(600);
    check("allowance_exact_fill", admitted[1][0] == OUT_NQ_ALLOW_CELLS && errors == 0, $sformatf(
          "normal queue holds %0d of %0d cells", admitted[1][0], OUT_NQ_ALLOW_CELLS));
    drain("allowance_fill", 2000);

    // random lengths from every input, normal queue and a SAQ
    out_stall[2][0] = 1'b1;
    out_stall[2][1] = 1'b1;
    set_cam(2, 0, 1'b1, route_t'(5), 1);
    feed_random_route = 1'b1;
    feed_match_prefix = route_t'(5);
    feed_match_turns = 1;
    feed_match_pct = 50;
    feed_len_lo = 1;
    feed_len_hi = MAX_PLEN;
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][2]  = 1'b1;
      feed_out[i][2] = 2;
    end
    run(1500);
    for (int i = 0; i < NPORT; i++) feed_on[i][2] = 1'b0;
    run(50);
    none_fits = 1'b1;
    total = 0;
    for (int i = 0; i < NPORT; i++) begin
      if (queue[i][2].size() != 0) begin
        int oq = int'(ref_lookup(2, queue[i][2][0].route));
        if (admitted[2][oq] + cells(queue[i][2][0].len) <= allowance(oq)) none_fits = 1'b0;
      end
    end
    check("allowance_no_overrun", errors == 0, $sformatf(
          "normal queue %0d of %0d, SAQ %0d of %0d cells",
          admitted[2][0],
          OUT_NQ_ALLOW_CELLS,
          admitted[2][1],
          OUT_SAQ_ALLOW_CELLS
          ));
    check("allowance_no_room_left_unused", none_fits,
          "each waiting head compared with the room left in its queue");
    feed_random_route = 1'b0;
    drain("allowance", 4000);
  endtask

  task automatic test_full_output();
    int window = 3000;
    reset_dut();
    // outputs 1 to 4 stalled and full, input 0 keeps queues to them and to output 5
    for (int o = 1; o <= 4; o++) begin
      out_stall[o][0] = 1'b1;
      feed_on[0][o]   = 1'b1;
      feed_out[0][o]  = o;
      feed_on[1][o]   = 1'b1;
      feed_out[1][o]  = o;
    end
    feed_on[0][5] = 1'b1;
    feed_out[0][5] = 5;
    feed_len_lo = 1;
    feed_len_hi = 2;
    run(1000);
    clear_metrics();
    run(window);
    check("full_output_others_served", grants_out[5] >= window / 2 - 8, $sformatf(
          "output 5 gets %s grants per cycle while outputs 1 to 4 are full",
          rate(
              grants_out[5], window
          )
          ));
    check("full_output_allowance", errors == 0 && admitted[1][0] <= OUT_NQ_ALLOW_CELLS, $sformatf(
          "output 1 holds %0d cells", admitted[1][0]));
    drain("full_output", 4000);
  endtask

  task automatic test_race_one_queue();
    int granted_1;
    int granted_2;
    reset_dut();
    out_stall[2][1] = 1'b1;
    set_cam(2, 0, 1'b1, route_t'(5), 1);
    add_packet(4, 2, 2, route_t'('h1fd), MAX_PLEN);
    run(20);
    check("race_setup", admitted[2][1] == MAX_PKT_CELLS, $sformatf(
          "SAQ holds %0d cells", admitted[2][1]));
    add_packet(1, 2, 2, route_t'('h2c5), MAX_PLEN);
    add_packet(2, 2, 2, route_t'('h3a5), MAX_PLEN);
    run(60);
    granted_1 = grants_in[1];
    granted_2 = grants_in[2];
    check("race_one_admitted",
          granted_1 + granted_2 == 1 && admitted[2][1] == OUT_SAQ_ALLOW_CELLS && errors == 0,
          $sformatf(
          "inputs 1 and 2 granted %0d and %0d, SAQ holds %0d of %0d cells",
          granted_1,
          granted_2,
          admitted[2][1],
          OUT_SAQ_ALLOW_CELLS
          ));
    out_stall[2][1] = 1'b0;
    run(60);
    check("race_loser_after_free", grants_in[1] + grants_in[2] == 2, $sformatf(
          "%0d of the two packets granted after the SAQ frees cells", grants_in[1] + grants_in[2]));
    drain("race", 2000);
  endtask

  task automatic test_cam_change();
    int window = 6000;
    int grants_before;
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      feed_on[i][6]  = 1'b1;
      feed_out[i][6] = 6;
    end
    feed_random_route = 1'b1;
    feed_match_prefix = route_t'('o31);
    feed_match_turns = 2;
    feed_match_pct = 60;
    feed_len_lo = 1;
    feed_len_hi = 4;
    drain_delay = 3;
    clear_metrics();
    for (int n = 0; n < window / 4; n++) begin
      int k = int'($urandom % 2);
      cam_early = ($urandom % 2) == 0;
      case ($urandom % 4)
        0: set_cam(6, k, 1'b1, route_t'('o31), 2);
        1: set_cam(6, k, 1'b1, route_t'('o1), 1);
        2: set_cam(6, k, 1'b0, route_t'('o31), 2);
        default: set_cam(6, 2, 1'b1, route_t'('o231), 3);
      endcase
      run(int'($urandom % 6));
    end
    cam_early = 1'b0;
    grants_before = grants_out[6];
    check(
        "cam_change_lookup", errors == 0, $sformatf(
        "%0d grants checked against the CAM of the cycle before, %0d errors", grants_out[6], errors
        ));
    check("cam_change_progress", grants_before > window / 8, $sformatf(
          "output 6 granted %0d packets under constant CAM changes", grants_before));
    feed_random_route = 1'b0;
    drain("cam_change", 4000);
  endtask

  function automatic logic grantable_into(int o);
    if (!out_ready[o] || output_pending[o] >= XBAR_PEND) return 1'b0;
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NDQ; q++) begin
        if (head_valid[i][q] && head_eligible[i][q] && queue[i][q].size() != 0
            && queue[i][q][0].out == o && input_pending[i] < XFER_PEND)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_port_reset();
    int earlier;
    int ready_at;
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NDQ; q++) begin
        feed_on[i][q]  = 1'b1;
        feed_out[i][q] = q;
      end
    end
    feed_len_lo = 1;
    feed_len_hi = MAX_PLEN;
    drain_delay = 4;
    run(500);
    // reset port 3 in mid-traffic, then access it in the first cycle after
    port_rst[3] = 1'b1;
    for (int q = 0; q < NDQ; q++) feed_on[3][q] = 1'b0;
    run(40);
    port_rst[3] = 1'b0;
    earlier = grants_out[3];
    feed_on[3][5] = 1'b1;
    // Output 3 takes grants once its buffer is ready. The wait is counted from the first cycle
    // in which some input could be granted into it, because every transfer slot of an input
    // can still be taken by packets granted before the reset. The wait is held to the fairness
    // bound of maximum-size packets, because this traffic mixes lengths up to 32 words.
    while (!out_ready[3]) run(1);
    while (!grantable_into(3) && grants_out[3] == earlier) run(1);
    ready_at = int'(cyc);
    while (grants_out[3] == earlier && int'(cyc) - ready_at < 400) run(1);
    check("port_reset_ready", grants_out[3] > earlier && int'(cyc) - ready_at <= 8 * 17 + 8,
          $sformatf(
          "first grant into port 3 %0d cycles after an input could be granted", int'(cyc) - ready_at
          ));
    run(300);
    check("port_reset_rules", errors == 0, $sformatf(
          "grants to or from port 3 in reset, %0d errors", errors));
    check("port_reset_resume", grants_out[3] > earlier && grants_q[3][5] > 0, $sformatf(
          "port 3 served again, %0d grants as output", grants_out[3] - earlier));
    // fence port 6 for a while; heads for it are discarded by the queue units
    port_fence[6] = 1'b1;
    run(200);
    port_fence[6] = 1'b0;
    run(200);
    check("port_fence_rules", errors == 0, $sformatf(
          "grants to or from port 6 fenced, %0d errors", errors));
    drain("port_reset", 6000);
  endtask

  task automatic test_block_toggle(int cycles);
    int count = 0;
    reset_dut();
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NDQ; q++) begin
        feed_on[i][q]  = 1'b1;
        feed_out[i][q] = q;
      end
    end
    feed_len_lo = 1;
    feed_len_hi = 8;
    while (count < cycles) begin
      int gap = 1 + int'($urandom % 4);
      case ($urandom % 4)
        0: port_fence[3] = !port_fence[3];
        1: port_rst[5] = !port_rst[5];
        2: ready_off[6] = !ready_off[6];
        default: port_fence[0] = !port_fence[0];
      endcase
      run(gap);
      count += gap;
    end
    port_fence = '0;
    port_rst   = '0;
    ready_off  = '0;
    check("block_toggle_rules",
          errors == 0 && grants_out[3] > 0 && grants_in[5] > 0
          && grants_out[6] > 0 && ready_cycles > 0,
          $sformatf(
          "fence, reset and ready toggled every 1 to 4 cycles, %0d grants to port 3, %0d errors",
          grants_out[3],
          errors
          ));
    drain("block_toggle", 8000);
  endtask

  task automatic test_head_changes(int cycles);
    reset_dut();
    set_cam(1, 0, 1'b1, route_t'('o2), 1);
    set_cam(2, 1, 1'b1, route_t'('o52), 2);
    feed_random_route = 1'b1;
    feed_match_prefix = route_t'('o52);
    feed_match_turns = 2;
    feed_match_pct = 50;
    feed_len_lo = 1;
    feed_len_hi = MAX_PLEN;
    drop_permille = 100;
    flicker_pct = 30;
    for (int i = 0; i < 4; i++) begin
      for (int q = 0; q < 4; q++) begin
        feed_on[i][q]  = 1'b1;
        feed_out[i][q] = q;
      end
    end
    run(cycles);
    check("head_changes", errors == 0 && sum(grants_in) > cycles / 8, $sformatf(
          "%0d grants, %0d heads dropped, %0d errors", sum(grants_in), discarded, errors));
    drop_permille = 0;
    flicker_pct = 0;
    feed_random_route = 1'b0;
    drain("head_changes", 4000);
  endtask

  task automatic test_random(int cycles);
    reset_dut();
    feed_random_route = 1'b1;
    feed_match_prefix = route_t'('o4);
    feed_match_turns = 1;
    feed_match_pct = 30;
    feed_len_lo = 1;
    feed_len_hi = MAX_PLEN;
    for (int i = 0; i < NPORT; i++) begin
      for (int q = 0; q < NQ; q++) begin
        feed_on[i][q]  = ($urandom % 3) != 0;
        feed_out[i][q] = (q < NDQ) ? q : int'($urandom % NPORT);
      end
    end
    for (int n = 0; n < cycles / 50; n++) begin
      int o = int'($urandom % NPORT);
      case ($urandom % 8)
        0: set_cam(o, int'($urandom % NSAQ), 1'b1, route_t'('o4), 1);
        1: set_cam(o, int'($urandom % NSAQ), 1'b1, route_t'('o14), 2);
        2: set_cam(o, int'($urandom % NSAQ), 1'b0, '0, 1);
        3: begin
          int q = int'($urandom % NOQ);
          out_stall[o][q] = !out_stall[o][q];
        end
        4: eligible_knob[o][$urandom%NQ] = ($urandom % 4) != 0;
        5: drain_delay = int'($urandom % 20);
        6: port_fence[o] = ($urandom % 4) == 0 && !port_rst[o];
        default: port_rst[o] = ($urandom % 6) == 0 && !port_fence[o];
      endcase
      run(50);
    end
    port_fence = '0;
    port_rst   = '0;
    for (int i = 0; i < NPORT; i++) for (int q = 0; q < NQ; q++) eligible_knob[i][q] = 1'b1;
    check("random_rules", errors == 0, $sformatf(
          "%0d grants, %0d heads discarded, %0d errors", sum(grants_in), discarded, errors));
    feed_random_route = 1'b0;
    drain("random", 20000);
  endtask

  // BUSY HEADS AND FENCED GRANTS
  // Packet H sits at input 0 queue 3 for output 2. The queue unit decides to drop it, or output
  // 2 is fenced, at a sweep of cycles around its request. Each run ends in exactly one of: H
  // granted, H granted as a discard, or H dropped by the queue unit when it was not busy.
  localparam int SWEEP_IN = 0;
  localparam int SWEEP_Q = 3;
  localparam int SWEEP_OUT = 2;

  task automatic await_head(int i, int q);
    while (!(queue[i][q].size() != 0 && head_valid[i][q])) @(negedge clk);
  endtask

  task automatic mark_discard(int i, int q, int id);
    if (queue[i][q].size() != 0 && queue[i][q][0].id == id) discard_wanted[i][q] = 1'b1;
  endtask

  // Fills the normal queue of output o with one-cell packets while it is stalled, and checks
  // that it reaches its allowance exactly.
  task automatic exact_fill(string name, int o);
    out_stall[o][0] = 1'b1;
    feed_on[1][o] = 1'b1;
    feed_out[1][o] = o;
    feed_len_lo = 1;
    feed_len_hi = CELL_WORDS;
    run(600);
    feed_on[1][o] = 1'b0;
    check({name, "_exact_fill"}, admitted[o][0] == OUT_NQ_ALLOW_CELLS && errors == 0, $sformatf(
          "output %0d normal queue holds %0d of %0d cells afterwards",
          o,
          admitted[o][0],
          OUT_NQ_ALLOW_CELLS
          ));
    drain(name, 4000);
  endtask

  task automatic test_busy_sweep();
    string outcomes = "";
    bit ok = 1'b1;
    bit seen_grant = 1'b0;
    bit seen_drop = 1'b0;
    reset_dut();
    for (int offset = -1; offset <= 4; offset++) begin
      int grants_before = grants_q[SWEEP_IN][SWEEP_Q];
      int drops_before = rule_drops;
      int id = next_id;
      int grants_now;
      int drops_now;
      add_packet(SWEEP_IN, SWEEP_Q, SWEEP_OUT, route_t'('h11), 8);
      add_packet(SWEEP_IN, SWEEP_Q, SWEEP_OUT, route_t'('h22), MAX_PLEN);
      if (offset < 0) mark_discard(SWEEP_IN, SWEEP_Q, id);
      await_head(SWEEP_IN, SWEEP_Q);
      if (offset >= 0) begin
        run(offset);
        mark_discard(SWEEP_IN, SWEEP_Q, id);
      end
      run(40);
      grants_now = grants_q[SWEEP_IN][SWEEP_Q] - grants_before;
      drops_now  = rule_drops - drops_before;
      if (grants_now == 2 && drops_now == 0) begin
        outcomes   = {outcomes, " G"};
        seen_grant = 1'b1;
      end else if (grants_now == 1 && drops_now == 1) begin
        outcomes  = {outcomes, " D"};
        seen_drop = 1'b1;
      end else begin
        outcomes = {outcomes, " ?"};
        ok = 1'b0;
      end
    end
    check("busy_sweep", ok && seen_grant && seen_drop && errors == 0, $sformatf(
          "drop marked at offsets -1 to 4:%s (G granted, D dropped)", outcomes));
    drain("busy_sweep", 2000);
  endtask

  // The request is refused for room while the drop is marked, so the head must be dropped
  // soon after its busy flag falls, and never granted.
  task automatic test_busy_refused();
    string waits = "";
    bit ok = 1'b1;
    reset_dut();
    out_stall[SWEEP_OUT][0] = 1'b1;
    feed_on[1][SWEEP_OUT] = 1'b1;
    feed_out[1][SWEEP_OUT] = SWEEP_OUT;
    feed_len_lo = MAX_PLEN;
    feed_len_hi = MAX_PLEN;
    run(300);
    feed_on[1][SWEEP_OUT] = 1'b0;
    for (int offset = 0; offset <= 3; offset++) begin
      int grants_before = grants_q[SWEEP_IN][SWEEP_Q];
      int drops_before = rule_drops;
      int id = next_id;
      int waited = 0;
      add_packet(SWEEP_IN, SWEEP_Q, SWEEP_OUT, route_t'('h33), MAX_PLEN);
      await_head(SWEEP_IN, SWEEP_Q);
      run(offset);
      mark_discard(SWEEP_IN, SWEEP_Q, id);
      while (rule_drops == drops_before && waited < 20) begin
        run(1);
        waited++;
      end
      waits = {waits, $sformatf(" %0d", waited)};
      if (rule_drops != drops_before + 1 || grants_q[SWEEP_IN][SWEEP_Q] != grants_before
          || waited > 4)
        ok = 1'b0;
    end
    check("busy_refused", ok && admitted[SWEEP_OUT][0] == OUT_NQ_ALLOW_CELLS && errors == 0,
          $sformatf("refused heads dropped%s cycles after marking (at most 4)", waits));
    drain("busy_refused", 4000);
  endtask

  task automatic test_fence_in_flight();
    string outcomes = "";
    bit ok = 1'b1;
    reset_dut();
    for (int offset = 0; offset <= 4; offset++) begin
      int grants_before = grants_q[SWEEP_IN][SWEEP_Q];
      int drops_before = rule_drops;
      int fenced_before = fenced_grants;
      int grants_now;
      add_packet(SWEEP_IN, SWEEP_Q, SWEEP_OUT, route_t'('h44), MAX_PLEN);
      await_head(SWEEP_IN, SWEEP_Q);
      run(offset);
      port_fence[SWEEP_OUT] = 1'b1;
      run(10);
      port_fence[SWEEP_OUT] = 1'b0;
      run(30);
      grants_now = grants_q[SWEEP_IN][SWEEP_Q] - grants_before;
      case ({
        grants_now, fenced_grants - fenced_before, rule_drops - drops_before
      })
        {32'd1, 32'd0, 32'd0} : outcomes = {outcomes, " G"};
        {32'd0, 32'd1, 32'd0} : outcomes = {outcomes, " F"};
        {32'd0, 32'd0, 32'd1} : outcomes = {outcomes, " D"};
        default: begin
          outcomes = {outcomes, " ?"};
          ok = 1'b0;
        end
      endcase
    end
    check("fence_in_flight", ok && fenced_grants > 0 && errors == 0, $sformatf(
          "fence at offsets 0 to 4:%s (G granted, F discard grant, D dropped)", outcomes));
    exact_fill("fence_in_flight", SWEEP_OUT);
  endtask

  // The queue unit marks the head for a drop, so it shows it ineligible, and then the output
  // is fenced, at every pair of offsets.
  task automatic test_withdraw_before_discard();
    int runs = 0;
    int bad = 0;
    int outcome  [3] = '{0, 0, 0};
    reset_dut();
    for (int withdraw = 0; withdraw <= 2; withdraw++) begin
      for (int fence = withdraw; fence <= withdraw + 2; fence++) begin
        int grants_before = grants_q[SWEEP_IN][SWEEP_Q];
        int drops_before = rule_drops;
        int fenced_before = fenced_grants;
        int id = next_id;
        int total;
        add_packet(SWEEP_IN, SWEEP_Q, SWEEP_OUT, route_t'('h55), 5);
        await_head(SWEEP_IN, SWEEP_Q);
        for (int cycle = 0; cycle <= fence; cycle++) begin
          if (cycle == withdraw) mark_discard(SWEEP_IN, SWEEP_Q, id);
          if (cycle == fence) port_fence[SWEEP_OUT] = 1'b1;
          else run(1);
        end
        run(10);
        port_fence[SWEEP_OUT] = 1'b0;
        run(30);
        outcome[0] += grants_q[SWEEP_IN][SWEEP_Q] - grants_before;
        outcome[1] += fenced_grants - fenced_before;
        outcome[2] += rule_drops - drops_before;
        total = grants_q[SWEEP_IN][SWEEP_Q] - grants_before + fenced_grants - fenced_before
            + rule_drops - drops_before;
        if (total != 1) bad++;
        runs++;
      end
    end
    check("withdraw_before_discard", bad == 0 && errors == 0, $sformatf(
          "%0d runs: %0d granted, %0d discard grants, %0d dropped, %0d with no single outcome",
          runs,
          outcome[0],
          outcome[1],
          outcome[2],
          bad
          ));
    exact_fill("withdraw_before_discard", SWEEP_OUT);
  endtask

  function automatic int sum(int values[NPORT]);
    int total = 0;
    foreach (values[k]) total += values[k];
    return total;
  endfunction

  // SEQUENCE
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("alloc_tb seed %0d", seed);
    port_fence = '0;
    port_rst   = '0;
    ready_off  = '0;
    model_clear();

    test_idle_latency();
    test_min_single_queue();
    test_min_many_queues();
    test_max_packets();
    test_fairness(1, 24);
    test_fairness(MAX_PLEN, 8 * 17 + 8);
    test_allowance();
    test_full_output();
    test_race_one_queue();
    test_cam_change();
    test_busy_sweep();
    test_busy_refused();
    test_fence_in_flight();
    test_withdraw_before_discard();
    test_port_reset();
    test_block_toggle(4000);
    test_head_changes(4000);
    test_random(20000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "alloc_tb failed");
    $finish;
  end

endmodule
