// Unit testbench of the input queues, checked against a queue model.
module inq_tb;
  import pc_pkg::*;

  localparam int PORT = 3;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = 20000;

  typedef struct {
    header_t hdr;
    iq_t queue;
    int cells;
    int sent_words;  // words the link delivered, fewer than hdr.len when aborted
    logic bad;
    logic [CRC32_W-1:0] crc;
    logic [WORD_W-1:0] words[MAX_PLEN];
  } packet_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;
  bit   trace = 0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  pc_cfg_if cfg ();
  pc_rxpkt_if pkt ();
  pc_req_if req ();
  pc_beat_if beat ();
  pc_bufstat_if bufstat ();
  pc_notify_if notify ();
  pc_stat_if stat ();
  pc_err_if err ();

  pc_inq #(
      .PORT(PORT)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .pkt    (pkt),
      .req    (req),
      .beat   (beat),
      .bufstat(bufstat),
      .notify (notify),
      .stat   (stat),
      .err    (err)
  );

  always #5 clk = ~clk;

  // MODEL STATE
  packet_t queues[NIQ][$];
  packet_t transfers[$];  // granted, in grant order
  packet_t writing_packet;
  bit writing_active;
  int model_used = 0;
  int grants = 0;
  int dones = 0;
  int expected_credit_errors = 0;
  int seen_credit_errors = 0;
  int expected_parity_errors = 0;
  int seen_parity_errors = 0;
  int drops = 0;
  int beats_in_packet = 0;  // payload rows sent of transfers[0]
  bit in_packet = 0;
  bit expect_close = 0;
  port_t close_port;
  bit back_to_back_due = 0;
  int accepted = 0;
  int delivered = 0;
  int closes = 0;
  int coincide = 0;  // grants in a cycle that also had a discard waiting
  int saq_delivered = 0;

  // STIMULUS KNOBS
  int load_percent = 60;
  int word_percent = 80;
  int ready_percent = 70;
  int grant_percent = 50;
  int abort_percent = 5;
  int bad_percent = 5;
  bit rx_enable = 1;
  bit grant_enable = 1;
  int long_percent = 30;

  // CAM FAULT AND SAQ KNOBS
  bit saq_forced = 0;
  prefix_t forced_prefix[NSAQ];
  logic [NSAQ-1:0] forced_valid;
  logic [NSAQ-1:0] forced_parity;

  // RECEIVE DRIVER STATE
  typedef enum {
    RX_IDLE,
    RX_RESP,
    RX_WORDS,
    RX_END
  } rx_state_e;
  rx_state_e rx_state = RX_IDLE;
  packet_t rx_packet;
  int rx_words_sent;
  int rx_abort_after;
  bit rx_expect_accept;
  int rx_gap;
  bit force_header = 0;  // send a header now whatever the credit
  bit want_rst = 0;
  logic [NPORT-1:0] want_fence = '0;
  int force_header_len = 32;

  task automatic fail(input string what);
    failed++;
    $display("[%0d] FAIL %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else fail(what);
  endtask

  function automatic int cells_for(input int len);
    return (len + CELL_WORDS - 1) / CELL_WORDS;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Longest matching forced entry, or the detection queue of turn 0.
  function automatic iq_t expected_queue(input route_t route);
    int best;
    int best_len;
    best = -1;
    best_len = 0;
    if (saq_forced) begin
      for (int k = 0; k < NSAQ; k++) begin
        if (forced_valid[k] && prefix_match(
                route, forced_prefix[k]
            ) && int'(forced_prefix[k].len) > best_len) begin
          best = k;
          best_len = int'(forced_prefix[k].len);
        end
      end
    end
    if (best >= 0) return iq_t'(IQ_SAQ_BASE + best);
    return iq_t'(route[TURN_W-1:0]);
  endfunction

  function automatic port_t expected_out(input iq_t queue);
    if (queue < iq_t'(NDQ)) return port_t'(queue);
    return forced_prefix[queue-iq_t'(NDQ)].prefix[TURN_W-1:0];
  endfunction

  function automatic route_t random_route();
    route_t route;
    route = route_t'({$urandom(), $urandom()});
    if (saq_forced && ($urandom_range(0, 99) < 60)) begin
      int k;
      k = $urandom_range(0, NSAQ - 1);
      if (forced_valid[k]) begin
        route = (route & ~prefix_mask(forced_prefix[k].len)) | forced_prefix[k].prefix;
      end
    end
    return route;
  endfunction

  function automatic packet_t new_packet(input int len);
    packet_t p;
    route_t  route_in;
    route_in = random_route();
    p.hdr.crc = 16'($urandom());
    p.hdr.fseq = 12'($urandom());
    p.hdr.len = plen_t'(len);
    p.hdr.route = route_in >> TURN_W;
    p.queue = expected_queue(route_in);
    p.cells = cells_for(len);
    p.crc = $urandom();
    p.bad = ($urandom_range(0, 99) < bad_percent);
    p.sent_words = len;
    for (int w = 0; w < MAX_PLEN; w++) p.words[w] = random_word();
    pkt.route_in = route_in;
    pkt.out_port = route_in[TURN_W-1:0];
    return p;
  endfunction

  // RESETS AND CONFIGURATION
  task automatic idle_inputs();
    pkt.hdr_valid = 1'b0;
    pkt.data_valid = 1'b0;
    pkt.end_valid = 1'b0;
    pkt.end_bad = 1'b0;
    req.grant_valid = 1'b0;
    req.grant_q = '0;
  endtask

  initial begin
    cfg.iso_en = 1'b1;
    cfg.xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
    cfg.xon_cells = cell_cnt_t'(DEF_XON_CELLS);
    cfg.out_xoff_cells = cell_cnt_t'(DEF_OUT_XOFF_CELLS);
    cfg.out_xon_cells = cell_cnt_t'(DEF_OUT_XON_CELLS);
    cfg.credit_window = 8'(DEF_CREDIT_WINDOW);
    cfg.refresh_cycles = 16'(DEF_REFRESH_CYCLES);
    cfg.ack_timeout = 16'(DEF_ACK_TIMEOUT);
    cfg.hol_timeout = 16'(DEF_HOL_TIMEOUT);
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    cfg.port_rst = '0;
    cfg.port_fence = '0;
    notify.valid = 1'b0;
    notify.xon = 1'b0;
    notify.prefix = '0;
    notify.sender = '0;
    bufstat.xoff_ack = 1'b0;
    beat.ready = 1'b0;
    pkt.hdr = '0;
    pkt.route_in = '0;
    pkt.out_port = '0;
    pkt.data = '0;
    pkt.end_crc = '0;
    idle_inputs();
  end

  // RECEIVE DRIVER
  // Plays the link receiver. Like flow control, it sends a header only when the advertised
  // cells cover it, unless a test forces one through.
  task automatic drive_rx();
    pkt.hdr_valid  = 1'b0;
    pkt.data_valid = 1'b0;
    pkt.end_valid  = 1'b0;
    case (rx_state)
      RX_IDLE: begin
        int len;
        len = ($urandom_range(0, 99) < long_percent) ? $urandom_range(17, MAX_PLEN) :
            $urandom_range(1, 16);
        if (force_header) len = force_header_len;
        if (rx_gap > 0) begin
          rx_gap--;
        end else if (force_header || (rx_enable && !cfg.port_rst[PORT] && $urandom_range(
                0, 99
            ) < load_percent && int'(bufstat.avail_cells) >= cells_for(
                len
            ))) begin
          rx_packet = new_packet(len);
          pkt.hdr_valid = 1'b1;
          pkt.hdr = rx_packet.hdr;
          rx_expect_accept = !cfg.port_rst[PORT] && !cfg.port_fence[PORT]
              && int'(bufstat.avail_cells) >= rx_packet.cells;
          if (rx_expect_accept) begin
            queues[rx_packet.queue].push_back(rx_packet);
            model_used += rx_packet.cells;
            writing_active = 1;
          end else if (!cfg.port_rst[PORT] && !cfg.port_fence[PORT]) begin
            expected_credit_errors++;
          end
          rx_abort_after = ($urandom_range(0, 99) < abort_percent) ? $urandom_range(0, len - 1) :
              len;
          rx_words_sent = 0;
          force_header = 0;
          rx_state = RX_RESP;
        end
      end
      RX_RESP: begin
        check(pkt.hdr_resp_valid === 1'b1, "response one cycle after the header");
        check(pkt.hdr_accept === rx_expect_accept, $sformatf(
              "accept %0b expected %0b (avail rule)", pkt.hdr_accept, rx_expect_accept));
        if (pkt.hdr_accept === 1'b1) accepted++;
        rx_state = (pkt.hdr_accept === 1'b1) ? RX_WORDS : RX_IDLE;
        rx_gap   = $urandom_range(0, 3);
        if (rx_state == RX_WORDS) drive_words();
      end
      RX_WORDS: drive_words();
      RX_END: begin
        if ($urandom_range(0, 99) < word_percent) begin
          bit aborted;
          aborted = rx_words_sent < int'(rx_packet.hdr.len);
          pkt.end_valid = 1'b1;
          pkt.end_bad = rx_packet.bad || aborted;
          pkt.end_crc = rx_packet.crc;
          update_written(rx_words_sent, rx_packet.bad || aborted);
          writing_active = 0;
          rx_gap = $urandom_range(1, 4);
          rx_state = RX_IDLE;
        end
      end
      default:  rx_state = RX_IDLE;
    endcase
  endtask

  task automatic drive_words();
    if (rx_words_sent == rx_abort_after) begin
      rx_state = RX_END;
    end else if ($urandom_range(0, 99) < word_percent) begin
      pkt.data_valid = 1'b1;
      pkt.data = rx_packet.words[rx_words_sent];
      rx_words_sent++;
      if (rx_words_sent == rx_abort_after) rx_state = RX_END;
    end
  endtask

  task automatic update_written(input int words, input bit bad);
    foreach (transfers[i]) begin
      if (transfers[i].hdr === rx_packet.hdr) begin
        transfers[i].sent_words = words;
        transfers[i].bad = bad;
      end
    end
    foreach (queues[rx_packet.queue][i]) begin
      if (queues[rx_packet.queue][i].hdr === rx_packet.hdr) begin
        queues[rx_packet.queue][i].sent_words = words;
        queues[rx_packet.queue][i].bad = bad;
      end
    end
  endtask

  // ALLOCATOR MODEL
  task automatic drive_grant();
    iq_t choices[$];
    req.grant_valid = 1'b0;
    if (!grant_enable || (grants - dones) >= XFER_PEND || cfg.port_rst[PORT]) return;
    if ($urandom_range(0, 99) >= grant_percent) return;
    for (int q = 0; q < NIQ; q++) begin
      if (req.head_valid[q] && req.head_eligible[q]) choices.push_back(iq_t'(q));
    end
    if (choices.size() == 0) return;
    req.grant_q = choices[$urandom_range(0, choices.size()-1)];
    req.grant_valid = 1'b1;
    grants++;
    if (queues[req.grant_q].size() == 0) begin
      fail($sformatf("granted queue %0d is empty in the model", req.grant_q));
      return;
    end
    transfers.push_back(queues[req.grant_q].pop_front());
  endtask

  // HEAD CHECKS
  task automatic check_heads();
    for (int q = 0; q < NIQ; q++) begin
      if (req.head_valid[q] === 1'b1) begin
        if (queues[q].size() == 0) begin
          fail($sformatf("queue %0d shows a head but the model queue is empty", q));
        end else begin
          check(
              req.head_route[q] === queues[q][0].hdr.route && req.head_len[q] === queues[q][0].hdr.len
                && req.head_out[q] === expected_out(
              iq_t'(q)), $sformatf(
              "queue %0d head route %h len %0d out %0d, expected %h %0d %0d",
              q,
              req.head_route[q],
              req.head_len[q],
              req.head_out[q],
              queues[q][0].hdr.route,
              queues[q][0].hdr.len,
              expected_out(
                  iq_t'(q)
              )
              ));
          check(cfg.port_fence[req.head_out[q]] === 1'b0, "head shown for a fenced output");
        end
      end
      if (q < NDQ) check(req.head_eligible[q] === 1'b1, "detection queue always eligible");
    end
  endtask

  // BEAT CHECKS
  task automatic check_beat();
    bit handshake;
    handshake = (beat.valid === 1'b1) && (beat.ready === 1'b1);
    if (back_to_back_due) begin
      check(beat.valid === 1'b1 && beat.sop === 1'b1, "back-to-back header follows eop at once");
      back_to_back_due = 0;
    end
    if (cfg.port_rst[PORT] || expect_close) begin
      if (beat.valid === 1'b1) begin
        check(
            expect_close && beat.eop === 1'b1 && beat.bad === 1'b1 && beat.sop === 1'b0
              && beat.port === close_port,
            "only a closing eop and bad beat during reset");
        if (handshake) begin
          expect_close = 0;
          closes++;
        end
      end
      return;
    end
    if (beat.valid !== 1'b1) return;
    if (trace) begin
      $display("[%0d] beat ready %b sop %b eop %b mask %b bad %b data %h", cycle, beat.ready,
               beat.sop, beat.eop, beat.wmask, beat.bad, beat.data);
    end
    if (transfers.size() == 0) begin
      fail("beat with no granted packet");
      return;
    end
    check(beat.port === expected_out(transfers[0].queue), "beat port is the destination output");
    if (!in_packet) begin
      check(
          beat.sop === 1'b1 && beat.wmask === 2'b00 && beat.eop === 1'b0
            && beat.data[WORD_W-1:0] === transfers[0].hdr,
          $sformatf(
          "header beat %h expected %h (grant order)", beat.data[WORD_W-1:0], transfers[0].hdr));
      if (handshake) begin
        in_packet = 1;
        beats_in_packet = 0;
      end
    end else begin
      packet_t p;
      int len;
      int rows;
      int first;
      logic [ROW_WORDS-1:0] mask;
      p = transfers[0];
      len = int'(p.hdr.len);
      rows = (len + 1) / 2;
      first = 2 * beats_in_packet;
      mask = (first + 1 < len) ? 2'b11 : 2'b01;
      check(beat.sop === 1'b0 && beat.wmask === mask && beat.eop === (beats_in_packet == rows - 1),
            $sformatf(
            "row %0d of %0d: sop %b mask %b eop %b",
            beats_in_packet,
            rows,
            beat.sop,
            beat.wmask,
            beat.eop
            ));
      if (first + int'(mask[1]) < p.sent_words) begin
        check(
            beat.data[WORD_W-1:0] === p.words[first] &&
              (!mask[1] || beat.data[ROW_W-1:WORD_W] === p.words[first+1]),
            $sformatf(
            "row %0d data %h expected %h_%h",
            beats_in_packet,
            beat.data,
            p.words[first+1],
            p.words[first]
            ));
      end
      if (beats_in_packet == rows - 1) begin
        check(beat.bad === p.bad, $sformatf("bad %b expected %b", beat.bad, p.bad));
        if (!p.bad) check(beat.crc === p.crc, "crc from the trailer");
      end
      if (handshake) begin
        beats_in_packet++;
        if (beats_in_packet == rows) begin
          check(req.xfer_done === 1'b1, "xfer_done with the eop beat");
          in_packet = 0;
          model_used -= p.cells;
          delivered++;
          if (p.queue >= iq_t'(NDQ)) saq_delivered++;
          void'(transfers.pop_front());
          back_to_back_due = transfers.size() > 0;
        end
      end
    end
  endtask

  // OTHER OUTPUT CHECKS
  task automatic check_misc();
    if (req.xfer_done === 1'b1) dones++;
    check(dones <= grants, "no more done reports than grants");
    if (req.grant_valid === 1'b1 && dut.discard_found === 1'b1 && !dut.discard_busy) coincide++;
    if (stat.in_drop === 1'b1) begin
      int dropped;
      dropped = -1;
      for (int q = 0; q < NIQ; q++) begin
        if (dropped < 0 && queues[q].size() > 0 && cfg.port_fence[expected_out(iq_t'(q))]) begin
          dropped = q;
        end
      end
      if (dropped < 0) begin
        fail("in_drop with no packet for a fenced output");
      end else begin
        model_used -= queues[dropped][0].cells;
        void'(queues[dropped].pop_front());
        drops++;
      end
    end
    if (err.ev.valid === 1'b1) begin
      if (trace) $display("[%0d] error event %s", cycle, err.ev.code.name());
      if (err.ev.code == ERR_CREDIT && err.ev.unit == UNIT_INQ) seen_credit_errors++;
      else if (err.ev.code == ERR_CAM_PARITY && err.ev.unit == UNIT_INQ) seen_parity_errors++;
      else fail($sformatf("unexpected error event code %0d unit %0d", err.ev.code, err.ev.unit));
    end
    check(bufstat.xoff_req === 1'b0, "no upstream Xoff without isolation");
  endtask

  // CYCLE LOOP
  // Controls change just after the clock edge, so every check below sees this cycle's values.
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    if (!rst_n) return;
    if (want_rst && !cfg.port_rst[PORT]) reset_model();
    cfg.port_rst[PORT] = want_rst;
    cfg.port_fence = want_fence;
    #1;
    if (!cfg.port_rst[PORT] && !saq_forced) begin
      check(int'(bufstat.avail_cells) <= IN_CELLS - model_used, $sformatf(
            "avail %0d above %0d free in the model", bufstat.avail_cells, IN_CELLS - model_used));
    end
    beat.ready = ($urandom_range(0, 99) < ready_percent);
    drive_rx();
    #1;
    check_heads();
    drive_grant();
    #1;
    check_beat();
    check_misc();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Stops new traffic and waits until every packet has left or been dropped.
  task automatic drain(input string phase);
    int waited;
    bit saved_rx;
    saved_rx = rx_enable;
    rx_enable = 0;
    waited = 0;
    while ((rx_state != RX_IDLE || transfers.size() > 0 || grants != dones
            || model_packets() > 0) && waited < DRAIN_CYCLES) begin
      step();
      waited++;
    end
    run(8);
    check(waited < DRAIN_CYCLES && !expect_close, $sformatf(
          "%s drained within %0d cycles", phase, DRAIN_CYCLES));
    if (!saq_forced) begin
      check(int'(bufstat.avail_cells) == IN_CELLS - model_used, $sformatf(
            "%s: avail %0d after drain, expected %0d",
            phase,
            bufstat.avail_cells,
            IN_CELLS - model_used
            ));
    end
    rx_enable = saved_rx;
  endtask

  function automatic int model_packets();
    int n;
    n = 0;
    for (int q = 0; q < NIQ; q++) n += queues[q].size();
    return n;
  endfunction

  task automatic port_reset(input int cycles, input bit header_after);
    want_rst = 1;
    run(cycles);
    want_rst = 0;
    if (header_after) begin
      force_header = 1;
      force_header_len = $urandom_range(1, MAX_PLEN);
    end
  endtask

  task automatic reset_model();
    if (in_packet) begin
      expect_close = 1;
      close_port   = expected_out(transfers[0].queue);
    end
    in_packet = 0;
    back_to_back_due = 0;
    transfers.delete();
    for (int q = 0; q < NIQ; q++) queues[q].delete();
    model_used = 0;
    writing_active = 0;
    rx_state = RX_IDLE;
  endtask

  // DIRECTED: IDLE LATENCY
  task automatic latency_test();
    int  start;
    int  head_cycle;
    int  beat_cycle;
    iq_t q;
    drain("before latency");
    grant_enable = 0;
    rx_enable = 0;
    ready_percent = 100;
    force_header = 1;
    force_header_len = 4;
    step();
    start = cycle;
    q = rx_packet.queue;
    head_cycle = -1;
    while (head_cycle < 0 && cycle < start + 20) begin
      step();
      if (req.head_valid[q] === 1'b1) head_cycle = cycle;
    end
    check(head_cycle >= 0 && head_cycle - start <= 2, $sformatf(
          "header to head in %0d cycles, budget 2", head_cycle - start));
    grant_enable = 1;
    grant_percent = 100;
    start = -1;
    beat_cycle = -1;
    while (beat_cycle < 0 && cycle < head_cycle + 40) begin
      step();
      if (start < 0 && grants > dones) start = cycle;
      if (start >= 0 && beat.valid === 1'b1 && beat.sop === 1'b1) beat_cycle = cycle;
    end
    check(beat_cycle >= 0 && beat_cycle - start <= 2, $sformatf(
          "grant to header beat in %0d cycles, budget 2", beat_cycle - start));
    rx_enable = 1;
    grant_percent = 50;
    ready_percent = 70;
    drain("after latency");
  endtask

  // DIRECTED: BACK-TO-BACK SMALL PACKETS
  task automatic streaming_test();
    int rows_seen;
    int beat_cycles;
    int start;
    drain("before streaming");
    grant_enable  = 0;
    long_percent  = 100;
    load_percent  = 100;
    word_percent  = 100;
    abort_percent = 0;
    run(400);
    rx_enable = 0;
    while (rx_state != RX_IDLE) step();
    grant_enable = 1;
    grant_percent = 100;
    ready_percent = 100;
    rows_seen = 0;
    beat_cycles = 0;
    start = cycle;
    while ((transfers.size() > 0 || model_packets() > 0) && cycle < start + 4000) begin
      step();
      if (beat.valid === 1'b1 && beat.ready === 1'b1) rows_seen++;
      beat_cycles++;
    end
    $display("[%0d] streaming: %0d beats in %0d cycles", cycle, rows_seen, beat_cycles);
    check(rows_seen * 10 >= beat_cycles * 8, "stored packets stream at 80% of beats or better");
    load_percent = 60;
    word_percent = 80;
    long_percent = 30;
    abort_percent = 5;
    grant_percent = 50;
    ready_percent = 70;
    rx_enable = 1;
    drain("after streaming");
  endtask

  // DIRECTED: CREDIT VIOLATION
  task automatic credit_test();
    int errors_before;
    drain("before credit");
    grant_enable = 0;
    load_percent = 100;
    long_percent = 100;
    while (int'(bufstat.avail_cells) >= MAX_PKT_CELLS) step();
    while (rx_state != RX_IDLE) step();
    errors_before = expected_credit_errors;
    force_header = 1;
    force_header_len = MAX_PLEN;
    run(10);
    check(expected_credit_errors == errors_before + 1, "an oversize header was sent");
    grant_enable = 1;
    load_percent = 60;
    long_percent = 30;
    drain("after credit");
  endtask

  // DIRECTED: FENCES
  task automatic fence_test();
    port_t output_port;
    int drops_before;
    drain("before fence");
    grant_percent = 90;
    ready_percent = 100;
    load_percent  = 100;
    long_percent  = 0;
    for (int round = 0; round < 3; round++) begin
      output_port  = port_t'((PORT + $urandom_range(1, NPORT - 1)) % NPORT);
      drops_before = drops;
      grant_enable = 0;
      run(400);
      want_fence[output_port] = 1'b1;
      grant_enable = 1;
      run(1600);
      drain("fenced output");
      check(drops > drops_before, $sformatf(
            "packets for fenced output %0d dropped (%0d)", output_port, drops - drops_before));
      want_fence[output_port] = 1'b0;
    end
    grant_percent = 50;
    ready_percent = 70;
    load_percent = 60;
    long_percent = 30;
    want_fence[PORT] = 1'b1;
    run(500);
    want_fence[PORT] = 1'b0;
    drain("own port fenced");
  endtask

  // DIRECTED: ISOLATION SLOTS FORCED INTO THE CAM
  // No allocation exists yet, so entries are forced to test the lookup, the queue choice
  // and the isolation queues' heads.
  task automatic saq_test();
    drain("before isolation slots");
    saq_forced = 1;
    forced_valid = 4'b1111;
    forced_prefix[0] = '{len: 4'd1, prefix: route_t'(3'd5)};
    forced_prefix[1] = '{len: 4'd2, prefix: route_t'({3'd2, 3'd5})};
    forced_prefix[2] = '{len: 4'd3, prefix: route_t'({3'd7, 3'd2, 3'd5})};
    forced_prefix[3] = '{len: 4'd2, prefix: route_t'({3'd1, 3'd6})};
    forced_parity = {^forced_prefix[3], ^forced_prefix[2], ^forced_prefix[1], ^forced_prefix[0]};
    force dut.u_cam.valid_q = forced_valid;
    force dut.u_cam.entry_q = {
      forced_prefix[3], forced_prefix[2], forced_prefix[1], forced_prefix[0]
    };
    force dut.u_cam.parity_q = forced_parity;
    run(4000);
    drain("isolation slots");
    force dut.u_cam.parity_q = forced_parity ^ 4'b0100;
    expected_parity_errors++;
    run(20);
    release dut.u_cam.parity_q;
    release dut.u_cam.entry_q;
    release dut.u_cam.valid_q;
    saq_forced = 0;
    port_reset(4, 0);
    run(300);
    drain("after isolation slots");
  endtask

  // CAM UNIT TEST
  logic cam_clear;
  logic cam_set_valid;
  logic [SAQ_W-1:0] cam_set_index;
  prefix_t cam_set_prefix;
  logic cam_free_valid;
  logic [SAQ_W-1:0] cam_free_index;
  route_t cam_route;
  logic cam_hit;
  logic [SAQ_W-1:0] cam_index;
  logic [NSAQ-1:0] cam_entry_valid;
  prefix_t [NSAQ-1:0] cam_entry;
  logic [NSAQ-1:0] cam_parity_error;
  logic [NSAQ-1:0] cam_parity;

  pc_cam #(
      .N(NSAQ)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cam_clear),
      .set_valid   (cam_set_valid),
      .set_index   (cam_set_index),
      .set_prefix  (cam_set_prefix),
      .free_valid  (cam_free_valid),
      .free_index  (cam_free_index),
      .lookup_route(cam_route),
      .lookup_hit  (cam_hit),
      .lookup_index(cam_index),
      .entry_valid (cam_entry_valid),
      .entry       (cam_entry),
      .parity_error(cam_parity_error)
  );

  function automatic prefix_t random_prefix();
    prefix_t p;
    p.len = turns_t'($urandom_range(1, 4));
    p.prefix = route_t'($urandom_range(0, 63)) & prefix_mask(p.len);
    return p;
  endfunction

  task automatic cam_test(input int operations);
    bit model_valid[NSAQ];
    prefix_t model_entry[NSAQ];
    for (int k = 0; k < NSAQ; k++) model_valid[k] = 0;
    cam_clear = 1'b0;
    cam_set_valid = 1'b0;
    cam_free_valid = 1'b0;
    for (int n = 0; n < operations; n++) begin
      int best;
      int op;
      @(posedge clk);
      #1;
      cam_clear = 1'b0;
      cam_set_valid = 1'b0;
      cam_free_valid = 1'b0;
      op = $urandom_range(0, 99);
      if (op < 2) begin
        cam_clear = 1'b1;
      end else if (op < 30) begin
        prefix_t p;
        int k;
        bit unique_prefix;
        p = random_prefix();
        k = $urandom_range(0, NSAQ - 1);
        unique_prefix = 1;
        for (int j = 0; j < NSAQ; j++) begin
          if (j != k && model_valid[j] && model_entry[j] == p) unique_prefix = 0;
        end
        if (unique_prefix) begin
          cam_set_valid  = 1'b1;
          cam_set_index  = SAQ_W'(k);
          cam_set_prefix = p;
        end
      end else if (op < 45) begin
        cam_free_valid = 1'b1;
        cam_free_index = SAQ_W'($urandom_range(0, NSAQ - 1));
      end
      cam_route = route_t'({$urandom(), $urandom()}) & ~route_t'(6'h3f) |
          route_t'($urandom_range(0, 63));
      #1;
      best = -1;
      for (int k = 0; k < NSAQ; k++) begin
        if (model_valid[k] && prefix_match(
                cam_route, model_entry[k]
            ) && (best < 0 || model_entry[k].len > model_entry[best].len)) begin
          best = k;
        end
      end
      check(cam_hit === (best >= 0) && (best < 0 || cam_index === SAQ_W'(best)), $sformatf(
            "cam lookup %h hit %b index %0d, expected %0d", cam_route, cam_hit, cam_index, best));
      for (int k = 0; k < NSAQ; k++) begin
        check(cam_entry_valid[k] === model_valid[k] && cam_parity_error[k] === 1'b0,
              "cam entry state");
      end
      if (cam_clear) begin
        for (int k = 0; k < NSAQ; k++) model_valid[k] = 0;
      end else begin
        if (cam_free_valid) model_valid[cam_free_index] = 0;
        if (cam_set_valid) begin
          model_valid[cam_set_index] = 1;
          model_entry[cam_set_index] = cam_set_prefix;
        end
      end
    end

    // parity fault on a valid entry
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
    cam_free_valid = 1'b0;
    cam_set_valid = 1'b1;
    cam_set_index = 2'd1;
    cam_set_prefix = '{len: 4'd3, prefix: route_t'(9'o123)};
    @(posedge clk);
    #1;
    cam_set_valid = 1'b0;
    #1;
    check(cam_parity_error[1] === 1'b0, "parity clean after a set");
    @(posedge clk);
    #1;
    cam_parity = u_cam.parity_q ^ 4'b0010;
    force u_cam.parity_q = cam_parity;
    #1;
    check(cam_parity_error[1] === 1'b1, "parity error seen on a flipped bit");
    release u_cam.parity_q;
    cam_clear = 1'b1;
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] FAIL watchdog", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("inq_tb seed %0d", seed);
    cam_clear = 1'b0;
    cam_set_valid = 1'b0;
    cam_free_valid = 1'b0;
    cam_route = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cam_test(3000);
    run(600);
    drain("warm-up");
    latency_test();
    run(20000);
    drain("random traffic");
    streaming_test();
    credit_test();
    fence_test();
    for (int n = 0; n < 6; n++) begin
      run($urandom_range(50, 2000));
      port_reset($urandom_range(1, 12), n % 2 == 1);
    end
    run(2000);
    drain("resets under traffic");
    ready_percent = 20;
    grant_percent = 90;
    run(8000);
    ready_percent = 70;
    grant_percent = 50;
    drain("backpressure");
    saq_test();
    check(expected_credit_errors == seen_credit_errors, $sformatf(
          "credit error events %0d expected %0d", seen_credit_errors, expected_credit_errors));
    check(expected_parity_errors == seen_parity_errors, $sformatf(
          "CAM parity events %0d expected %0d", seen_parity_errors, expected_parity_errors));
    check(grants == dones, $sformatf("grants %0d done reports %0d", grants, dones));
    $display(
        "grants beside a drop %0d, accepted %0d delivered %0d (%0d from isolation queues) dropped %0d grants %0d closed %0d",
        coincide, accepted, delivered, saq_delivered, drops, grants, closes);
    check(closes > 0 && saq_delivered > 0 && drops > 0,
          "reset close, isolation and fence cases ran");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "inq_tb failed");
    $finish;
  end

endmodule
