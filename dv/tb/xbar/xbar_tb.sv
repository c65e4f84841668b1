// Unit testbench of pc_xbar with its own grant source, input models and output checker.
module xbar_tb;
  import pc_pkg::*;

  localparam int MAX_CYCLES = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cyc = 0;

  always #5 clk = !clk;

  // INTERFACES AND DUT
  pc_cfg_if cfg ();
  pc_conn_if conn ();
  pc_err_if err ();
  pc_beat_if beat_in[NPORT] ();
  pc_beat_if beat_out[NPORT] ();

  pc_xbar u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .conn    (conn),
      .beat_in (beat_in),
      .beat_out(beat_out),
      .err     (err)
  );

  // DRIVEN AND OBSERVED VALUES
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] data;
    logic [ROW_WORDS-1:0] wmask;
    logic sop;
    logic eop;
    logic bad;
    logic [CRC32_W-1:0] crc;
    port_t port;
  } beat_t;

  beat_t [NPORT-1:0] in_beat;
  logic  [NPORT-1:0] in_close;  // the beat closes a transfer cut by a reset
  logic  [NPORT-1:0] beat_in_valid;  // a normal beat is withdrawn in a reset cycle
  logic  [NPORT-1:0] in_ready;
  beat_t [NPORT-1:0] out_beat;
  oq_t   [NPORT-1:0] out_oq;
  logic  [NPORT-1:0] port_rst;
  logic  [NPORT-1:0] grant_valid;
  port_t [NPORT-1:0] grant_src;
  oq_t   [NPORT-1:0] grant_oq;

  for (genvar p = 0; p < NPORT; p++) begin : g_if
    assign beat_in_valid[p] = in_beat[p].valid && (!port_rst[p] || in_close[p]);
    assign beat_in[p].valid = beat_in_valid[p];
    assign beat_in[p].data = in_beat[p].data;
    assign beat_in[p].wmask = in_beat[p].wmask;
    assign beat_in[p].sop = in_beat[p].sop;
    assign beat_in[p].eop = in_beat[p].eop;
    assign beat_in[p].bad = in_beat[p].bad;
    assign beat_in[p].crc = in_beat[p].crc;
    assign beat_in[p].port = in_beat[p].port;
    assign beat_in[p].oq = oq_t'(p);
    assign in_ready[p] = beat_in[p].ready;

    assign beat_out[p].ready = 1'b1;
    assign out_beat[p].valid = beat_out[p].valid;
    assign out_beat[p].data = beat_out[p].data;
    assign out_beat[p].wmask = beat_out[p].wmask;
    assign out_beat[p].sop = beat_out[p].sop;
    assign out_beat[p].eop = beat_out[p].eop;
    assign out_beat[p].bad = beat_out[p].bad;
    assign out_beat[p].crc = beat_out[p].crc;
    assign out_beat[p].port = beat_out[p].port;
    assign out_oq[p] = beat_out[p].oq;
  end

  // The allocator never grants from a port in reset, not even in the cycle the reset starts.
  for (genvar o = 0; o < NPORT; o++) begin : g_grant
    assign conn.grant_valid[o] = grant_valid[o] && !port_rst[grant_src[o]];
  end
  assign conn.grant_src = grant_src;
  assign conn.grant_oq = grant_oq;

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
  assign cfg.port_fence = '0;
  assign cfg.port_rst = port_rst;

  // RESULTS
  int passed = 0;
  int failed = 0;
  int errors = 0;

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

  // MODEL STATE
  // The output must see exactly the beats that its input handed over. A port reset closes the
  // running transfer with the input's own eop and bad beat, and drops the transfers not yet
  // started, which the crossbar then ends with one empty beat carrying sop, eop and bad.
  typedef struct {
    int src;
    int out;
    int oq;
    beat_t beats[$];
    beat_t passed[$];  // beats accepted from the input, as the output must see them
    int sent;
    int seen;
    bit closing;
    bit dropped;
  } transfer_t;

  transfer_t transfer[int];
  int input_xfers[NPORT][$];
  int output_xfers[NPORT][$];
  int next_id = 0;
  int dones[NPORT];
  int packets_out[NPORT];
  int busy_out[NPORT];
  int dropped_seen;
  int closed_seen;
  int last_grant[NPORT];  // transfer offered as a grant in the cycle, -1 for none

  // KNOBS
  int grant_pct = 50;
  int valid_pct = 100;
  bit permutation = 1'b0;  // input i sends to output i only
  int len_lo = 1;
  int len_hi = MAX_PLEN;
  bit grants_on = 1'b0;

  function automatic beat_t make_beat(int out, bit sop, bit eop, int words);
    beat_t b;
    b.valid = 1'b1;
    b.data  = {$urandom, $urandom, $urandom, $urandom};
    b.wmask = sop ? 2'b00 : ((words == 1) ? 2'b01 : 2'b11);
    b.sop   = sop;
    b.eop   = eop;
    b.bad   = eop && ($urandom % 8 == 0);
    b.crc   = eop ? $urandom : '0;
    b.port  = port_t'(out);
    return b;
  endfunction

  task automatic add_transfer(int i, int o);
    transfer_t t;
    int len = len_lo + int'($urandom % (len_hi - len_lo + 1));
    int rows = (len + 1) / 2;
    t.src = i;
    t.out = o;
    t.oq = int'($urandom % NOQ);
    t.sent = 0;
    t.seen = 0;
    t.closing = 1'b0;
    t.dropped = 1'b0;
    t.beats.push_back(make_beat(o, 1'b1, 1'b0, 0));
    for (int r = 0; r < rows; r++) begin
      t.beats.push_back(make_beat(o, 1'b0, r == rows - 1, (r == rows - 1 && len % 2 == 1) ? 1 : 2));
    end
    transfer[next_id] = t;
    input_xfers[i].push_back(next_id);
    output_xfers[o].push_back(next_id);
    next_id++;
  endtask

  // MODEL STEP
  // Grants are drawn for the next cycle like the allocator would give them: one per output and
  // per input, at most XBAR_PEND open per output and XFER_PEND per input.
  task automatic model_step();
    bit [NPORT-1:0] input_used;
    bit [NPORT-1:0] next_grant;
    port_t next_src[NPORT];
    oq_t next_oq[NPORT];

    // Grants the reset gate took back
    for (int o = 0; o < NPORT; o++) begin
      if (last_grant[o] >= 0 && !conn.grant_valid[o]) begin
        int i = transfer[last_grant[o]].src;
        void'(output_xfers[o].pop_back());
        void'(input_xfers[i].pop_back());
        transfer.delete(last_grant[o]);
      end
    end

    // Input handshakes of the cycle
    for (int i = 0; i < NPORT; i++) begin
      if (beat_in_valid[i] && in_ready[i]) begin
        int id = input_xfers[i][0];
        beat_t b = in_beat[i];
        b.port = port_t'(i);
        transfer[id].passed.push_back(b);
        if (transfer[id].closing) begin
          void'(input_xfers[i].pop_front());
        end else begin
          transfer[id].sent++;
          if (transfer[id].sent == transfer[id].beats.size()) void'(input_xfers[i].pop_front());
        end
      end
    end

    // Output beats of the cycle
    for (int o = 0; o < NPORT; o++) begin
      int id;
      beat_t seen;
      if (conn.done[o]) dones[o]++;
      if (!out_beat[o].valid) continue;
      busy_out[o]++;
      if (output_xfers[o].size() == 0) begin
        error($sformatf("output %0d beat with no transfer open", o));
        continue;
      end
      id   = output_xfers[o][0];
      seen = out_beat[o];
      if (int'(seen.port) != transfer[id].src || int'(out_oq[o]) != transfer[id].oq)
        error($sformatf(
              "output %0d beat from %0d queue %0d, expected %0d queue %0d",
              o,
              seen.port,
              out_oq[o],
              transfer[id].src,
              transfer[id].oq
              ));
      if (transfer[id].dropped && transfer[id].passed.size() == 0) begin
        if (!(seen.sop && seen.eop && seen.bad && seen.wmask == '0))
          error($sformatf("output %0d dropped transfer %0d not ended by an empty bad beat", o, id));
        dropped_seen++;
        void'(output_xfers[o].pop_front());
        packets_out[o]++;
        transfer.delete(id);
      end else if (transfer[id].seen >= transfer[id].passed.size()) begin
        error($sformatf("output %0d beat that its input never sent", o));
      end else begin
        if (seen != transfer[id].passed[transfer[id].seen])
          error($sformatf("output %0d beat %0d of transfer %0d differs", o, transfer[id].seen, id));
        transfer[id].seen++;
        if (seen.eop) begin
          if (transfer[id].closing) closed_seen++;
          void'(output_xfers[o].pop_front());
          packets_out[o]++;
          transfer.delete(id);
        end
      end
    end

    // Port reset closes the running transfer and drops the others
    for (int i = 0; i < NPORT; i++) begin
      int keep = 0;
      if (!port_rst[i] || input_xfers[i].size() == 0) continue;
      if (transfer[input_xfers[i][0]].sent > 0) begin
        transfer[input_xfers[i][0]].closing = 1'b1;
        keep = 1;
      end
      while (input_xfers[i].size() > keep) begin
        transfer[input_xfers[i][keep]].dropped = 1'b1;
        input_xfers[i].delete(keep);
      end
    end

    // Grants for the next cycle
    input_used = '0;
    next_grant = '0;
    for (int o = 0; o < NPORT; o++) last_grant[o] = -1;
    for (int o = 0; o < NPORT; o++) begin
      int i = permutation ? o : int'($urandom % NPORT);
      if (!grants_on || int'($urandom % 100) >= grant_pct) continue;
      if (input_used[i] || port_rst[i]) continue;
      if (output_xfers[o].size() >= XBAR_PEND || input_xfers[i].size() >= XFER_PEND) continue;
      add_transfer(i, o);
      last_grant[o] = next_id - 1;
      input_used[i] = 1'b1;
      next_grant[o] = 1'b1;
      next_src[o] = port_t'(i);
      next_oq[o] = oq_t'(transfer[next_id-1].oq);
    end
    grant_valid <= next_grant;
    for (int o = 0; o < NPORT; o++) begin
      grant_src[o] <= next_grant[o] ? next_src[o] : port_t'($urandom);
      grant_oq[o]  <= next_grant[o] ? next_oq[o] : oq_t'($urandom);
    end

    // Input beats for the next cycle, with gaps as a cut-through packet would have
    for (int i = 0; i < NPORT; i++) begin
      beat_t b = '0;
      b.data = {$urandom, $urandom, $urandom, $urandom};
      b.port = port_t'($urandom);
      in_close[i] <= 1'b0;
      if (input_xfers[i].size() != 0 && transfer[input_xfers[i][0]].closing) begin
        b = '{
            valid: 1'b1,
            data: '0,
            wmask: 2'b01,
            sop: 1'b0,
            eop: 1'b1,
            bad: 1'b1,
            crc: '0,
            port: port_t'(transfer[input_xfers[i][0]].out)
        };
        in_close[i] <= 1'b1;
      end else if (input_xfers[i].size() != 0 && int'($urandom % 100) < valid_pct) begin
        int id = input_xfers[i][0];
        b = transfer[id].beats[transfer[id].sent];
      end
      in_beat[i] <= b;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= '0;
      in_beat <= '0;
      in_close <= '0;
      for (int o = 0; o < NPORT; o++) last_grant[o] = -1;
    end else begin
      model_step();
    end
    cyc <= cyc + 1;
  end

  // TEST HELPERS
  task automatic clear_metrics();
    for (int o = 0; o < NPORT; o++) begin
      dones[o] = 0;
      packets_out[o] = 0;
      busy_out[o] = 0;
    end
    dropped_seen = 0;
    closed_seen  = 0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    port_rst = '0;
    grants_on = 1'b0;
    for (int i = 0; i < NPORT; i++) begin
      input_xfers[i].delete();
      output_xfers[i].delete();
    end
    transfer.delete();
    clear_metrics();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(string name, int limit);
    int waited = 0;
    bit open;
    grants_on = 1'b0;
    do begin
      open = 1'b0;
      for (int o = 0; o < NPORT; o++) if (output_xfers[o].size() != 0) open = 1'b1;
      if (open) begin
        @(negedge clk);
        waited++;
      end
    end while (open && waited < limit);
    run(4);
    begin
      bit counts_match = 1'b1;
      for (int o = 0; o < NPORT; o++) if (dones[o] != packets_out[o]) counts_match = 1'b0;
      check({name, "_drain"}, !open && counts_match && errors == 0, $sformatf(
            "open transfers %0d after %0d cycles, done pulses %s packet ends, %0d errors",
            open,
            waited,
            counts_match ? "match" : "differ from",
            errors
            ));
    end
    errors = 0;
  endtask

  // TESTS
  task automatic test_back_to_back();
    int window = 4000;
    int worst = window;
    reset_dut();
    permutation = 1'b1;
    valid_pct   = 100;
    grant_pct   = 100;
    grants_on   = 1'b1;
    for (int l = 1; l <= MAX_PLEN; l = l * 2) begin
      len_lo = l;
      len_hi = l;
      run(50);
      clear_metrics();
      run(window / 4);
      for (int o = 0; o < NPORT; o++) if (busy_out[o] < worst) worst = busy_out[o];
    end
    check("back_to_back", worst >= window / 4 - 2, $sformatf(
          "worst output busy %0d of %0d cycles over lengths 1 to 32", worst, window / 4));
    drain("back_to_back", 2000);
  endtask

  task automatic test_random_traffic();
    reset_dut();
    permutation = 1'b0;
    valid_pct = 70;
    grant_pct = 40;
    len_lo = 1;
    len_hi = MAX_PLEN;
    grants_on = 1'b1;
    run(20000);
    check("random_traffic", errors == 0 && packets_out[0] > 100, $sformatf(
          "%0d packets through output 0, %0d errors", packets_out[0], errors));
    drain("random_traffic", 4000);
  endtask

  task automatic test_input_reset();
    int resets = 0;
    reset_dut();
    permutation = 1'b0;
    valid_pct = 60;
    grant_pct = 60;
    len_lo = 1;
    len_hi = MAX_PLEN;
    grants_on = 1'b1;
    for (int n = 0; n < 200; n++) begin
      int i = int'($urandom % NPORT);
      run(10 + int'($urandom % 40));
      port_rst[i] = 1'b1;
      resets++;
      run(1 + int'($urandom % 3));
      port_rst[i] = 1'b0;
    end
    check("input_reset", errors == 0 && dropped_seen > 0 && closed_seen > 0, $sformatf(
          "%0d resets, %0d transfers closed by the input, %0d dropped, %0d errors",
          resets,
          closed_seen,
          dropped_seen,
          errors
          ));
    drain("input_reset", 4000);
  endtask

  // SEQUENCE
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("xbar_tb seed %0d", seed);
    port_rst = '0;

    test_back_to_back();
    test_random_traffic();
    test_input_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "xbar_tb failed");
    $finish;
  end

endmodule
