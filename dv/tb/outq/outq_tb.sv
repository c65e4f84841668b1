// Unit testbench of the output queues, checked against a flow-order model.
module outq_tb;
  import pc_pkg::*;

  localparam int PORT = 5;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int NFLOW = 8;
  localparam int REFRESH = 64;
  localparam int MAX_LATENCY = 6;
  localparam int OFFER_CYCLES = 4;  // header beat to header offered, at a free link
  localparam int READY_CYCLES = 130;  // buffer rebuild after a port reset
  localparam int NOTE_CYCLES = 200;  // owed internal notification to the bus
  localparam int DISCARD_RETURN = MAX_PKT_CELLS + 5;  // drop report to the last cell freed

  typedef struct {
    header_t hdr;
    oq_t queue;
    port_t src;
    logic bad;
    logic [CRC32_W-1:0] crc;
    logic [WORD_W-1:0] words[MAX_PLEN];
    bit cancel;  // ended by the crossbar with one empty bad beat
    bit may_drop;  // bad, cancelled, fenced or caught by a port reset
    bit flushed;  // granted before a port reset
    bit faulted;  // granted before a buffer fault, may end bad
    bit started;  // header taken by the transmitter
  } packet_t;

  typedef struct {
    bit active;
    prefix_t prefix;
    int sent;
    int refreshed;
  } xoff_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  pc_cfg_if cfg ();
  pc_beat_if beat ();
  pc_room_if room ();
  pc_txpkt_if pkt ();
  pc_linkctl_if ctl ();
  pc_notify_if notify ();
  pc_stat_if stat ();
  pc_err_if err ();
  pc_err_if drop_err ();
  pc_obs_if obs ();

  pc_outq #(
      .PORT(PORT)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .beat    (beat),
      .room    (room),
      .pkt     (pkt),
      .ctl     (ctl),
      .notify  (notify),
      .stat    (stat),
      .obs     (obs),
      .err     (err),
      .drop_err(drop_err)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // MODEL STATE
  bit reported[int];  // packets named by a drop report
  int report_cycle[int];
  int faulted_bad = 0;  // packets cut short by a buffer fault
  packet_t packets[int];  // by flow sequence number
  int flow_order[NFLOW][$];  // sequence numbers in grant order
  int queue_order[NOQ][$];
  int xbar_order[$];  // granted, not yet sent on the crossbar
  int owed[NOQ];  // the allocator's count of cells granted and not yet freed
  route_t flow_route[NFLOW];
  int next_seq = 0;
  int flow_delivered[NFLOW];
  int delivered = 0;
  int dropped = 0;
  int cancelled = 0;
  int drop_events = 0;
  int expected_refused = 0;
  int refused_events = 0;
  int other_errors = 0;
  xoff_t xoffs[$];

  // STIMULUS KNOBS
  int grant_rate = 50;  // percent per cycle
  int gap_rate = 20;  // percent of beat cycles left idle
  int ready_rate = 80;
  int bad_rate = 10;
  int max_len = 32;
  int credit_rate = 30;
  bit granting = 1'b0;
  bit ltx_on = 1'b1;
  bit hold_grants = 1'b0;  // the allocator makes no grant to a port in reset
  int only_flow = -1;
  int cancel_rate = 0;
  bit all_may_drop = 1'b0;  // a timeout may take any packet
  bit xbar_hold = 1'b0;  // the crossbar starts no new packet
  int beat_wait_lo = 3;
  int beat_wait_hi = 6;
  bit notify_on = 1'b1;  // the notification bus takes events

  // DRIVEN SIGNALS
  initial begin
    cfg.iso_en = 1'b1;
    cfg.xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
    cfg.xon_cells = cell_cnt_t'(DEF_XON_CELLS);
    cfg.out_xoff_cells = cell_cnt_t'(DEF_OUT_XOFF_CELLS);
    cfg.out_xon_cells = cell_cnt_t'(DEF_OUT_XON_CELLS);
    cfg.credit_window = 8'(DEF_CREDIT_WINDOW);
    cfg.refresh_cycles = 16'(REFRESH);
    cfg.ack_timeout = 16'(DEF_ACK_TIMEOUT);
    cfg.hol_timeout = 16'(DEF_HOL_TIMEOUT);
    cfg.residency = RESIDENCY_W'(DEF_RESIDENCY);
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    cfg.port_rst = '0;
    cfg.port_fence = '0;
    beat.valid = 1'b0;
    beat.sop = 1'b0;
    beat.eop = 1'b0;
    beat.bad = 1'b0;
    beat.crc = '0;
    beat.data = '0;
    beat.wmask = '0;
    beat.port = '0;
    beat.oq = '0;
    room.grant_valid = 1'b0;
    room.grant_q = '0;
    room.grant_src = '0;
    room.grant_cells = '0;
    pkt.ready = 1'b0;
    ctl.cw_valid = 1'b0;
    ctl.cw_type = CW_IDLE;
    ctl.cw_body = '0;
    notify.ready = 1'b0;
  end

  // FLOWS
  // Routes share their low turns in pairs so that one prefix covers several flows.
  initial begin
    for (int f = 0; f < NFLOW; f++) begin
      flow_route[f] = route_t'({$urandom(f + 77)} & 30'h3fff_ffff);
      flow_route[f][2:0] = 3'(f / 2);
      flow_route[f][5:3] = 3'(f % 2);
    end
  end

  function automatic int flow_of(input route_t route);
    for (int f = 0; f < NFLOW; f++) begin
      if (flow_route[f] == route) return f;
    end
    return -1;
  endfunction

  function automatic prefix_t make_prefix(input route_t route, input int turns);
    prefix_t p;
    p.len = turns_t'(turns);
    p.prefix = route & prefix_mask(turns_t'(turns));
    return p;
  endfunction

  // ALLOCATOR MODEL
  // A grant in cycle c follows the allocator's rules: the output was ready, out of reset and
  // showed no CAM change in cycle c - 1, showed none in c - 2 either, and the lookup uses the
  // CAM as exported in c - 1. A grant in the cycle of a release is therefore possible, and it
  // keeps the entry. The clocked driver reads the last cycle's values at the edge, and the
  // directed grants read the copies below.
  logic [NSAQ-1:0] cam_valid_prev = '0;
  prefix_t [NSAQ-1:0] cam_entry_prev = '0;
  bit ready_prev = 1'b0;
  bit reset_prev = 1'b0;
  bit cam_change_prev = 1'b0;
  bit cam_change_prev2 = 1'b0;
  bit lookup_prev = 1'b0;  // look up in the copies

  always @(posedge clk) begin
    cam_valid_prev   <= room.cam_valid;
    cam_entry_prev   <= room.cam_entry;
    ready_prev       <= room.ready;
    reset_prev       <= cfg.port_rst[PORT];
    cam_change_prev  <= room.cam_change;
    cam_change_prev2 <= cam_change_prev;
  end

  function automatic oq_t lookup(input route_t route);
    oq_t best = '0;
    int  best_len = 0;
    for (int k = 0; k < NSAQ; k++) begin
      prefix_t entry = lookup_prev ? cam_entry_prev[k] : room.cam_entry[k];
      bit valid = lookup_prev ? cam_valid_prev[k] : room.cam_valid[k];
      if (valid && prefix_match(route, entry) && int'(entry.len) > best_len) begin
        best = oq_t'(k + 1);
        best_len = int'(entry.len);
      end
    end
    return best;
  endfunction

  function automatic int allowance(input oq_t q);
    return (q == 0) ? OUT_NQ_ALLOW_CELLS : OUT_SAQ_ALLOW_CELLS;
  endfunction

  int pending_grants = 0;  // granted, eop beat not yet sent

  // The output takes a booked grant at the next clock edge, together with the free that it
  // shows in the same cycle, so the notification model reads the grant after that free.
  typedef struct {
    oq_t q;
    int  src;
    int  booked;
  } grant_note_t;
  grant_note_t grant_notes[$];

  // Books a grant of flow f in the model and returns its sequence number, or -1 if its queue
  // has no room.
  function automatic int book_grant(input int f, input int len, input int src, input bit bad,
                                    input bit cancel);
    packet_t p;
    int seq;
    p.hdr.route = flow_route[f];
    p.hdr.len = plen_t'(len);
    p.hdr.crc = 16'($urandom);
    p.queue = lookup(p.hdr.route);
    if (owed[p.queue] + int'(cells_of(p.hdr.len)) > allowance(p.queue)) return -1;
    seq = next_seq;
    next_seq = (next_seq + 1) % 4096;
    check(!packets.exists(seq), "sequence space exhausted");
    p.hdr.fseq = 12'(seq);
    p.src = port_t'(src);
    p.bad = bad;
    p.cancel = cancel;
    p.crc = $urandom;
    foreach (p.words[w]) p.words[w] = {$urandom, $urandom};
    p.may_drop = bad || cancel || all_may_drop;
    p.flushed = 1'b0;
    p.faulted = 1'b0;
    p.started = 1'b0;
    packets[seq] = p;
    flow_order[f].push_back(seq);
    queue_order[p.queue].push_back(seq);
    xbar_order.push_back(seq);
    owed[p.queue] += int'(cells_of(p.hdr.len));
    pending_grants++;
    grant_notes.push_back('{p.queue, src, cycle});
    return seq;
  endfunction

  always @(posedge clk) begin
    room.grant_valid <= 1'b0;
    if (rst_n && room.free_valid) begin
      owed[room.free_q] -= int'(room.free_cells);
      check(owed[room.free_q] >= 0, $sformatf("free of queue %0d below zero", room.free_q));
    end
    while (grant_notes.size() > 0) begin
      grant_note_t g;
      g = grant_notes.pop_front();
      note_grant(g.q, g.src, g.booked);
    end
    if (rst_n && room.free_valid) note_free(room.free_q);
    if (rst_n && granting && !hold_grants && room.ready && !cfg.port_rst[PORT]
        && !cfg.port_fence[PORT] && !room.cam_change && !cam_change_prev
        && pending_grants < XBAR_PEND && ($urandom_range(
            99
        ) < grant_rate)) begin
      int f;
      int seq;
      f = (only_flow < 0) ? $urandom_range(NFLOW - 1) : only_flow;
      seq = book_grant(
        f,
        $urandom_range(
            max_len, 1
        ),
        $urandom_range(
            NPORT - 1
        ),
        $urandom_range(
            99
        ) < bad_rate,
        $urandom_range(
            99) < cancel_rate
      );
      if (seq >= 0) begin
        room.grant_valid <= 1'b1;
        room.grant_q <= packets[seq].queue;
        room.grant_src <= packets[seq].src;
        room.grant_cells <= cells_of(packets[seq].hdr.len);
      end
    end
  end

  // A directed grant is made in the first cycle in which the allocator may grant, so it is
  // driven from the falling edge. With at_free set it waits for a cycle in which the output
  // also frees cells of queue at_free.
  int last_grant = -1;
  int last_free_cells = 0;  // cells of the free met by the last such grant

  task automatic grant_now(input int f, input int len, input int src, input bit cancel = 1'b0,
                           input int at_free = -1);
    do
      @(negedge clk);
    while (!ready_prev || reset_prev || cam_change_prev || cam_change_prev2 ||
           pending_grants >= XBAR_PEND ||
           (at_free >= 0 && !(room.free_valid && room.free_q == oq_t'(at_free))));
    if (at_free >= 0) last_free_cells = int'(room.free_cells);
    grant_here(f, len, src, cancel);
  endtask

  // Grants in the current cycle, from the falling edge, once the caller knows it may.
  task automatic grant_here(input int f, input int len, input int src, input bit cancel = 1'b0);
    int seq;
    lookup_prev = 1'b1;
    seq = book_grant(f, len, src, 1'b0, cancel);
    lookup_prev = 1'b0;
    last_grant = seq;
    check(seq >= 0, $sformatf("directed grant of flow %0d over its allowance", f));
    if (seq >= 0) begin
      room.grant_valid = 1'b1;
      room.grant_q = packets[seq].queue;
      room.grant_src = packets[seq].src;
      room.grant_cells = cells_of(packets[seq].hdr.len);
      @(negedge clk);
      room.grant_valid = 1'b0;
    end
  endtask

  // CROSSBAR MODEL
  int cancel_beats = 0;
  int beat_cycle[int];  // header beat of each packet
  int beat_seq = -1;
  int beat_row = 0;
  int beat_wait = 0;
  int sop_cycle = -1;
  bit idle_probe = 1'b0;
  int latency = -1;

  always @(posedge clk) begin
    beat.valid <= 1'b0;
    beat.sop   <= 1'b0;
    beat.eop   <= 1'b0;
    if (beat_seq < 0 && xbar_order.size() > 0 && !xbar_hold) begin
      beat_seq  = xbar_order.pop_front();
      beat_row  = -1;
      beat_wait = $urandom_range(beat_wait_hi, beat_wait_lo);
    end
    if (beat_seq >= 0) begin
      if (beat_wait > 0) begin
        beat_wait--;
      end else if (beat_row >= 0 && $urandom_range(99) < gap_rate) begin
      end else begin
        packet_t p;
        int rows;
        p = packets[beat_seq];
        rows = (int'(p.hdr.len) + 1) / 2;
        beat.valid <= 1'b1;
        beat.port <= p.src;
        beat.oq <= p.queue;
        if (beat_row < 0 && p.cancel) begin
          beat.sop   <= 1'b1;
          beat.eop   <= 1'b1;
          beat.bad   <= 1'b1;
          beat.crc   <= '0;
          beat.data  <= '0;
          beat.wmask <= '0;
          beat_seq = -1;
          pending_grants--;
          cancel_beats++;
        end else if (beat_row < 0) begin
          beat.sop   <= 1'b1;
          beat.data  <= {64'd0, p.hdr};
          beat.wmask <= '0;
          sop_cycle = cycle + 1;
          beat_cycle[beat_seq] = cycle + 1;
        end else begin
          beat.data  <= {p.words[2*beat_row+1], p.words[2*beat_row]};
          beat.wmask <= (2 * beat_row + 1 < int'(p.hdr.len)) ? 2'b11 : 2'b01;
          if (beat_row == rows - 1) begin
            beat.eop <= 1'b1;
            beat.bad <= p.bad;
            beat.crc <= p.crc;
            beat_seq = -1;
            pending_grants--;
          end
        end
        beat_row++;
      end
    end
  end

  // TRANSMITTER MODEL
  // In framing mode the model takes words as the link transmitter does: a START cycle before
  // the header and an END cycle after the last word, with no gap of its own.
  typedef enum int {
    FRAME_IDLE,
    FRAME_HDR,
    FRAME_PAY,
    FRAME_END
  } frame_e;

  bit framing = 1'b0;
  frame_e frame = FRAME_IDLE;
  int credit_limit = 24;
  int charged = 0;
  int replay_used = 0;
  int replay_words[$];
  int replay_age[$];

  int credit_cap = (1 << CRED_W) - 1;  // room limits set by directed tests
  int replay_cap = REPLAY_WORDS;
  int departed_queue[$];  // queue of each packet sent, while a directed test logs them
  bit log_departures = 1'b0;
  int room_cells;
  int room_words;

  always_comb begin
    room_cells = (credit_limit > charged) ? credit_limit - charged : 0;
    if (room_cells > credit_cap) room_cells = credit_cap;
    room_words = REPLAY_WORDS - replay_used;
    if (room_words > replay_cap) room_words = replay_cap;
  end

  assign pkt.room_cells = cred_t'(room_cells);
  assign pkt.room_words = (REPLAY_W + 1)'(room_words);

  always @(posedge clk) begin
    if (framing) begin
      frame_e next;
      next = frame;
      unique case (frame)
        FRAME_IDLE: if (pkt.valid && pkt.sop && ltx_on) next = FRAME_HDR;
        FRAME_HDR:  if (pkt.valid && pkt.ready) next = FRAME_PAY;
        FRAME_PAY:  if (pkt.valid && pkt.ready && pkt.eop) next = FRAME_END;
        default:    next = FRAME_IDLE;
      endcase
      frame <= next;
      pkt.ready <= next inside {FRAME_HDR, FRAME_PAY};
    end else begin
      pkt.ready <= ltx_on && ($urandom_range(99) < ready_rate);
    end
    if (pkt.valid && pkt.ready && pkt.sop && !cfg.port_rst[PORT]) begin
      header_t h;
      h = header_t'(pkt.data);
      check(int'(pkt.cells) <= room_cells && 1 + int'(h.len) <= room_words, $sformatf(
            "packet %0d of %0d cells and %0d words started with room for %0d cells and %0d words",
            h.fseq,
            pkt.cells,
            1 + int'(h.len),
            room_cells,
            room_words
            ));
      charged += int'(pkt.cells);
      replay_used += 1 + int'(h.len);
      replay_words.push_back(1 + int'(h.len));
      replay_age.push_back(cycle);
    end
    if (credit_limit < charged + 40 && $urandom_range(99) < credit_rate) credit_limit++;
    if (replay_age.size() > 0 && cycle - replay_age[0] > 40) begin
      replay_used -= replay_words.pop_front();
      void'(replay_age.pop_front());
    end
  end

  // WORD STREAM CHECK
  header_t out_hdr;
  int out_count = 0;
  bit out_open = 1'b0;
  logic [WORD_W-1:0] out_words[MAX_PLEN];

  function automatic int held_by(input route_t route);
    foreach (xoffs[i]) begin
      if (xoffs[i].active && prefix_match(
              route, xoffs[i].prefix
          ) && cycle - xoffs[i].sent > 6 && cycle - xoffs[i].refreshed < 2 * REFRESH) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic retire(input int seq);
    packet_t p;
    int f;
    p = packets[seq];
    f = flow_of(p.hdr.route);
    if (log_departures) departed_queue.push_back(int'(p.queue));
    check(p.hdr.fseq == 12'(seq), "packet record");
    while (flow_order[f].size() > 0 && flow_order[f][0] != seq) begin
      packet_t skipped;
      skipped = packets[flow_order[f][0]];
      check(skipped.may_drop, $sformatf(
            "flow %0d: packet %0d (queue %0d) overtaken by %0d (queue %0d)",
            f,
            flow_order[f][0],
            skipped.queue,
            seq,
            p.queue
            ));
      if (skipped.cancel) cancelled++;
      else dropped++;
      if (!skipped.cancel) begin
        check(reported.exists(flow_order[f][0]), $sformatf(
              "packet %0d dropped without a drop report", flow_order[f][0]));
      end
      reported.delete(flow_order[f][0]);
      packets.delete(flow_order[f][0]);
      void'(flow_order[f].pop_front());
    end
    check(!p.cancel, $sformatf("cancelled packet %0d delivered", seq));
    check(!reported.exists(seq), $sformatf("packet %0d delivered after its drop report", seq));
    check(!p.flushed, $sformatf("packet %0d granted before a port reset delivered", seq));
    flow_delivered[f]++;
    check(flow_order[f].size() > 0, $sformatf("packet %0d delivered twice or unknown", seq));
    if (flow_order[f].size() > 0) void'(flow_order[f].pop_front());
    packets.delete(seq);
  endtask

  // The hold is checked when a header is first offered, because it may wait for the
  // transmitter long after it was selected.
  bit offered = 1'b0;
  int offers[NFLOW];

  always @(posedge clk) begin
    if (rst_n && pkt.valid && pkt.sop && !offered && !cfg.port_rst[PORT]) begin
      header_t h;
      int x;
      h = header_t'(pkt.data);
      x = held_by(h.route);
      check(x < 0, $sformatf(
            "packet %0d offered while its route is in Xoff (%0d:%h sent %0d)",
            h.fseq,
            (x < 0) ? 0 : xoffs[x].prefix.len,
            (x < 0) ? 0 : xoffs[x].prefix.prefix,
            (x < 0) ? 0 : xoffs[x].sent
            ));
    end
    if (rst_n && pkt.valid && pkt.sop && !offered) begin
      header_t h;
      h = header_t'(pkt.data);
      offers[flow_of(h.route)]++;
    end
    offered <= pkt.valid && pkt.sop && !pkt.ready;
  end

  // The output applies a port reset a cycle after the register block shows it.
  always @(posedge clk) begin
    if (rst_n && reset_prev) begin
      check(!pkt.valid, "word offered to the transmitter in reset");
      check(!room.ready, "output ready in reset");
    end
    if (rst_n && cfg.port_rst[PORT]) out_open = 1'b0;
    if (rst_n && pkt.valid && !cfg.port_rst[PORT]) begin
      check(pkt.sop != out_open, $sformatf("word with sop %0d, packet open %0d", pkt.sop, out_open
            ));
    end
    if (rst_n && pkt.valid && pkt.ready && !cfg.port_rst[PORT]) begin
      if (pkt.sop) begin
        out_hdr   = header_t'(pkt.data);
        out_count = 0;
        out_open  = 1'b1;
        check(packets.exists(int'(out_hdr.fseq)), $sformatf("unknown header %h", pkt.data));
        if (idle_probe && latency < 0) latency = cycle - sop_cycle;
        if (packets.exists(int'(out_hdr.fseq))) packets[int'(out_hdr.fseq)].started = 1'b1;
      end else begin
        out_words[out_count] = pkt.data;
        out_count++;
        if (pkt.eop) begin
          int seq;
          packet_t p;
          seq = int'(out_hdr.fseq);
          out_open = 1'b0;
          if (packets.exists(seq) && packets[seq].faulted && pkt.bad) begin
            faulted_bad++;
          end else if (packets.exists(seq)) begin
            p = packets[seq];
            check(p.hdr == out_hdr, $sformatf("packet %0d header", seq));
            check(out_count == int'(p.hdr.len), $sformatf("packet %0d: %0d words", seq, out_count));
            for (int w = 0; w < out_count && w < int'(p.hdr.len); w++) begin
              check(out_words[w] == p.words[w], $sformatf("packet %0d word %0d", seq, w));
            end
            check(pkt.bad == p.bad, $sformatf("packet %0d bad flag", seq));
            check(pkt.crc == p.crc, $sformatf("packet %0d crc", seq));
            retire(seq);
            delivered++;
          end
        end
      end
    end
  end

  // DROP REPORTS AND ERROR EVENTS
  int obs_drops = 0;
  int err_count[32];
  int err_last_addr[32];
  bit expect_ras = 1'b0;  // a directed test checks the events it causes
  bit expect_fence = 1'b0;  // fenced drops are expected
  int fence_report_q[$];  // queues named by drop reports while fenced
  int fence_event_q[$];  // queues named by fenced drop events

  always @(posedge clk) begin
    if (rst_n && obs.out_drop) begin
      int seq;
      seq = int'(obs.out_drop_fseq);
      obs_drops++;
      if (!packets.exists(seq)) begin
        check(1'b0, $sformatf("drop report of unknown packet %0d", seq));
      end else begin
        check(packets[seq].hdr.route == obs.out_drop_route, $sformatf(
              "drop report of packet %0d with route %h", seq, obs.out_drop_route));
        check(packets[seq].queue == obs.out_drop_q, $sformatf(
              "drop report of packet %0d in queue %0d, granted into %0d",
              seq,
              obs.out_drop_q,
              packets[seq].queue
              ));
        check(packets[seq].may_drop, $sformatf("packet %0d dropped without a reason", seq));
        check(!reported.exists(seq), $sformatf("packet %0d reported twice", seq));
        reported[seq] = 1'b1;
        report_cycle[seq] = cycle;
      end
      if (expect_fence) fence_report_q.push_back(int'(obs.out_drop_q));
    end
    if (rst_n && err.ev.valid) begin
      err_count[int'(err.ev.code)]++;
      err_last_addr[int'(err.ev.code)] = int'(err.ev.addr);
    end
    if (rst_n && drop_err.ev.valid) begin
      check(drop_err.ev.unit == UNIT_OUTQ, "discard event from another unit");
      err_count[int'(drop_err.ev.code)]++;
      err_last_addr[int'(drop_err.ev.code)] = int'(drop_err.ev.addr);
      if (drop_err.ev.code == ERR_FENCED_DROP) fence_event_q.push_back(int'(drop_err.ev.addr));
    end
  end

  // Fenced drop events name the queues of the drop reports, in any order.
  task automatic fence_events_match(input string phase);
    fence_report_q.sort();
    fence_event_q.sort();
    check(fence_report_q == fence_event_q, $sformatf(
          "%s: %0d fenced drop events for %0d drop reports", phase, fence_event_q.size(),
          fence_report_q.size()));
    fence_report_q.delete();
    fence_event_q.delete();
  endtask

  // COVERAGE COUNTS
  int saq_grants = 0;
  int marker_waits = 0;
  int overflow_fills = 0;
  int cut_through = 0;
  int notify_events = 0;
  int words_taken = 0;

  always @(posedge clk) begin
    if (room.grant_valid && room.grant_q != 0) saq_grants++;
    if (dut.u_saq.u_iso.u_marker.mark_blocked != '0 && dut.head_valid[NOQ-1:1] != '0)
      marker_waits++;
    if (dut.u_saq.u_iso.ovf_fill) overflow_fills++;
    if (pkt.valid && pkt.ready && pkt.sop && dut.u_store.writing) cut_through++;
    if (notify.valid && notify.ready) notify_events++;
    if (pkt.valid && pkt.ready) words_taken++;
  end

  // INTERNAL NOTIFICATION MODEL
  // A SAQ enters internal Xoff on a grant that brings it to the output Xoff threshold. While in
  // Xoff every grant into it owes an XOFF naming its input, and falling to the Xon threshold
  // drops the owed XOFFs and owes one XON. Both thresholds are compared with the count after
  // the grant and the free of its cycle. A bus event meets what was owed before it.
  typedef struct {
    bit in_xoff;
    prefix_t ext;
    int owe_since[NPORT];  // -1 when no XOFF is owed to the input
    bit named[NPORT];  // the input sent into the SAQ in this episode
    int xon_since;  // -1 when no XON is owed
  } note_t;

  note_t note[NSAQ];
  int xoff_named[NPORT];
  int xon_seen = 0;

  function automatic prefix_t extend(input prefix_t p);
    prefix_t e;
    e.len = (p.len == turns_t'(NTURN)) ? p.len : p.len + turns_t'(1);
    e.prefix = {p.prefix[ROUTE_W-TURN_W-1:0], port_t'(PORT)};
    return e;
  endfunction

  function automatic void note_leave(input int k);
    note[k].in_xoff   = 1'b0;
    note[k].xon_since = cycle;
    foreach (note[k].owe_since[i]) note[k].owe_since[i] = -1;
  endfunction

  function automatic void note_grant(input oq_t q, input int src, input int since);
    int k;
    if (q == 0) return;
    k = int'(q) - 1;
    if (!note[k].in_xoff && owed[q] >= int'(cfg.out_xoff_cells)) begin
      note[k].in_xoff = 1'b1;
      note[k].ext = extend(room.cam_entry[k]);
      note[k].xon_since = -1;
      foreach (note[k].named[i]) begin
        note[k].named[i] = 1'b0;
        note[k].owe_since[i] = -1;
      end
    end
    if (note[k].in_xoff) begin
      note[k].named[src] = 1'b1;
      if (note[k].owe_since[src] < 0) note[k].owe_since[src] = since;
    end
  endfunction

  function automatic void note_free(input oq_t q);
    if (q != 0 && note[q-1].in_xoff && owed[q] <= int'(cfg.out_xon_cells)) note_leave(int'(q) - 1);
  endfunction

  initial begin
    foreach (note[k]) begin
      note[k].in_xoff   = 1'b0;
      note[k].xon_since = -1;
      foreach (note[k].owe_since[i]) note[k].owe_since[i] = -1;
    end
  end

  // EVENTS
  int notify_xoff[string];  // last event per prefix as the inputs see it

  function automatic int xoff_left();
    int count = 0;
    foreach (notify_xoff[key]) count += notify_xoff[key];
    return count;
  endfunction

  always @(posedge clk) begin
    notify.ready <= notify_on && ($urandom_range(99) < 50);
    if (rst_n && stat.out_drop) drop_events++;
    if (rst_n && err.ev.valid) begin
      if (err.ev.code == ERR_ALLOC_REFUSED) begin
        refused_events++;
      end else
      if (expect_ras && err.ev.code inside {ERR_HOL_TIMEOUT, ERR_CAM_PARITY, ERR_CAM_LOST,
                                                      ERR_FLUSH_DROP}) begin
      end else begin
        other_errors++;
        $display("cycle %0d: error event %s from unit %0d, address %h", cycle, err.ev.code.name(),
                 err.ev.unit, err.ev.addr);
      end
    end
    if (rst_n && drop_err.ev.valid) begin
      if (expect_ras && drop_err.ev.code == ERR_HOL_TIMEOUT) begin
      end else if (expect_fence && drop_err.ev.code == ERR_FENCED_DROP) begin
      end else begin
        other_errors++;
        $display("cycle %0d: discard event %s, address %h", cycle, drop_err.ev.code.name(),
                 drop_err.ev.addr);
      end
    end
    if (rst_n && notify.valid && notify.ready) begin
      string key;
      bit known;
      key   = $sformatf("%0d:%h", notify.prefix.len, notify.prefix.prefix);
      known = 1'b0;
      if (!notify.xon) begin
        bit link_known;
        link_known = 1'b0;
        foreach (xoffs[i]) begin
          if (extend(xoffs[i].prefix) == notify.prefix) link_known = 1'b1;
        end
        check(link_known, $sformatf("internal XOFF %s names no link Xoff prefix", key));
        foreach (note[k]) begin
          if (note[k].ext == notify.prefix && note[k].named[notify.sender]) begin
            known = 1'b1;
            if (note[k].owe_since[notify.sender] >= 0 && cycle > note[k].owe_since[notify.sender])
              note[k].owe_since[notify.sender] = -1;
          end
        end
        check(known, $sformatf(
              "internal XOFF %s names input %0d, which sent nothing into the queue",
              key,
              notify.sender
              ));
        xoff_named[notify.sender]++;
        notify_xoff[key] = 1;
      end else begin
        foreach (note[k]) begin
          if (note[k].ext == notify.prefix) begin
            known = 1'b1;
            note[k].xon_since = -1;
          end
        end
        check(known, $sformatf("internal XON %s for no isolation queue", key));
        xon_seen++;
        notify_xoff[key] = 0;
      end
    end
  end

  // Every owed event must reach the bus in time, counted while the bus takes events.
  always @(posedge clk) begin
    foreach (note[k]) begin
      if (!notify_on) begin
        foreach (note[k].owe_since[i]) if (note[k].owe_since[i] >= 0) note[k].owe_since[i] = cycle;
        if (note[k].xon_since >= 0) note[k].xon_since = cycle;
      end
      foreach (note[k].owe_since[i]) begin
        if (note[k].in_xoff && note[k].owe_since[i] >= 0
            && cycle - note[k].owe_since[i] > NOTE_CYCLES) begin
          check(1'b0, $sformatf(
                "internal XOFF %0d:%h naming input %0d owed since cycle %0d never sent",
                note[k].ext.len,
                note[k].ext.prefix,
                i,
                note[k].owe_since[i]
                ));
          note[k].owe_since[i] = -1;
        end
      end
      if (note[k].xon_since >= 0 && cycle - note[k].xon_since > NOTE_CYCLES) begin
        check(1'b0, $sformatf(
              "internal XON %0d:%h owed since cycle %0d never sent",
              note[k].ext.len,
              note[k].ext.prefix,
              note[k].xon_since
              ));
        note[k].xon_since = -1;
      end
    end
  end

  // LINK XOFF AND XON
  task automatic send_cw(input cw_type_e kind, input prefix_t p);
    @(posedge clk);
    ctl.cw_valid <= 1'b1;
    ctl.cw_type <= kind;
    ctl.cw_body <= '0;
    ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= p.len;
    ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= p.prefix;
    @(posedge clk);
    ctl.cw_valid <= 1'b0;
  endtask

  task automatic xoff(input prefix_t p);
    int found = -1;
    foreach (xoffs[i]) if (xoffs[i].prefix == p) found = i;
    if (found < 0) begin
      xoff_t x;
      x.prefix = p;
      xoffs.push_back(x);
      found = xoffs.size() - 1;
    end
    send_cw(CW_XOFF, p);
    // An Xoff that may have aged out counts as new.
    if (!xoffs[found].active || cycle - xoffs[found].refreshed >= 2 * REFRESH) begin
      xoffs[found].sent = cycle;
    end
    xoffs[found].active = 1'b1;
    xoffs[found].refreshed = cycle;
  endtask

  task automatic xon(input prefix_t p);
    send_cw(CW_XON, p);
    foreach (xoffs[i]) if (xoffs[i].prefix == p) xoffs[i].active = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // DRAIN
  task automatic drain(input string phase);
    int start;
    $display("cycle %0d: draining after the %s phase", cycle, phase);
    granting = 1'b0;
    start = cycle;
    while ((xbar_order.size() > 0 || pending_grants > 0 || owed_total() > 0 || dut.purging)
        && cycle - start < 20000) begin
      @(posedge clk);
    end
    wait_cycles(20);
    check(owed_total() == 0, $sformatf(
          "%s: allocator count not returned (%0d cells)", phase, owed_total()));
    for (int f = 0; f < NFLOW; f++) begin
      while (flow_order[f].size() > 0) begin
        check(packets[flow_order[f][0]].may_drop, $sformatf(
              "%s: packet %0d of flow %0d never delivered", phase, flow_order[f][0], f));
        if (packets[flow_order[f][0]].cancel) cancelled++;
        else dropped++;
        if (!packets[flow_order[f][0]].cancel) begin
          check(reported.exists(flow_order[f][0]), $sformatf(
                "%s: packet %0d dropped without a drop report", phase, flow_order[f][0]));
        end
        reported.delete(flow_order[f][0]);
        packets.delete(flow_order[f][0]);
        void'(flow_order[f].pop_front());
      end
    end
  endtask

  function automatic int owed_total();
    int total = 0;
    for (int q = 0; q < NOQ; q++) total += owed[q];
    return total;
  endfunction

  task automatic all_xon();
    foreach (xoffs[i]) begin
      if (xoffs[i].active) xon(xoffs[i].prefix);
    end
  endtask

  // Inputs clear their Xoff flags for this output while it is in reset, and the flushed SAQs
  // leave internal Xoff.
  int reset_mid_packet = 0;
  int ready_wait_max = 0;

  // Every packet granted before the reset is lost. The model is updated after the word of the
  // last cycle before the reset has been checked.
  task automatic port_reset(input int hold, input bit release_xbar = 1'b0);
    hold_grants = 1'b1;
    @(posedge clk);
    cfg.port_rst[PORT] <= 1'b1;
    @(negedge clk);
    if (out_open) reset_mid_packet++;
    foreach (packets[s]) begin
      packets[s].may_drop = 1'b1;
      packets[s].flushed  = 1'b1;
    end
    foreach (xoffs[i]) xoffs[i].active = 1'b0;
    foreach (note[k]) if (note[k].in_xoff) note_leave(k);
    notify_xoff.delete();
    wait_cycles(hold - 1);
    @(negedge clk);
    if (release_xbar) begin
      beat_wait_lo = 0;
      beat_wait_hi = 0;
      xbar_hold = 1'b0;
    end
    @(posedge clk);
    cfg.port_rst[PORT] <= 1'b0;
    hold_grants = 1'b0;
  endtask

  // Waits from the first cycle after a port reset until the output is ready, and grants a
  // packet in the first ready cycle, with its header beat in the next one.
  task automatic first_grant_after_reset(input int f);
    int waited = 0;
    @(negedge clk);
    check(!room.ready, "output ready in the first cycle after a port reset");
    while (!room.ready && waited <= READY_CYCLES + 10) begin
      @(negedge clk);
      waited++;
    end
    if (waited > ready_wait_max) ready_wait_max = waited;
    check(waited <= READY_CYCLES, $sformatf("output ready %0d cycles after a port reset", waited));
    beat_wait_lo = 0;
    beat_wait_hi = 0;
    grant_now(f, $urandom_range(max_len, 1), $urandom_range(NPORT - 1));
    wait_cycles(2);
    beat_wait_lo = 3;
    beat_wait_hi = 6;
  endtask

  // DIRECTED TESTS
  // Flows 0 and 1 share turn 0, flow 2 and flow 4 have turns of their own.
  localparam int FLOW_F = 0;
  localparam int FLOW_G = 2;
  localparam int FLOW_H = 4;

  // A cancelled grant frees its cells at once, sends nothing and keeps the packets around it.
  task automatic test_cancel();
    int  beats_before;
    int  words_before;
    oq_t q;
    $display("cycle %0d: cancelled grants", cycle);
    beats_before = cancel_beats;
    words_before = words_taken;
    grant_now(FLOW_F, 16, 2, 1'b1);
    q = packets[last_grant].queue;
    while (cancel_beats == beats_before) @(posedge clk);
    wait_cycles(4);
    check(owed[q] == 0, $sformatf("cancelled grant still holds %0d cells", owed[q]));
    check(words_taken == words_before, "a cancelled grant sent words");
    for (int n = 0; n < 24; n++) begin
      grant_now(n % 3 == 0 ? FLOW_G : FLOW_F, $urandom_range(max_len, 1), $urandom_range(NPORT - 1),
                n % 3 == 1);
    end
    drain("cancel");
  endtask

  // Cancelled grants on both sides of a marker in the normal queue. The SAQ of flow F must wait
  // until its older packet, stuck behind a packet in Xoff, has left.
  task automatic test_cancel_marker();
    prefix_t prefix_f;
    prefix_t prefix_g;
    $display("cycle %0d: cancelled grants around a marker", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    prefix_g = make_prefix(flow_route[FLOW_G], 1);
    flow_delivered = '{default: 0};
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    ltx_on = 1'b0;
    wait_cycles(5);
    grant_now(FLOW_G, 4, 1);
    grant_now(FLOW_G, 4, 1);
    grant_now(FLOW_F, 4, 3);
    wait_cycles(60);
    xbar_hold = 1'b1;
    grant_now(FLOW_H, 4, 5, 1'b1);
    xoff(prefix_g);
    wait_cycles(10);
    xoff(prefix_f);
    wait_cycles(10);
    xon(prefix_f);
    for (int n = 0; n < 2; n++) grant_now(FLOW_H, 4, 6, 1'b1);
    xbar_hold = 1'b0;
    grant_now(FLOW_H, 4, 6, 1'b1);
    grant_now(FLOW_F, 4, 3);
    grant_now(FLOW_F, 4, 3);
    check(packets[last_grant].queue != 0, "flow F not classified into its SAQ");
    wait_cycles(20);
    ltx_on = 1'b1;
    wait_cycles(300);
    check(flow_delivered[FLOW_F] == 0, $sformatf(
          "%0d packets of flow F sent while its older packet waits", flow_delivered[FLOW_F]));
    xon(prefix_g);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("cancel marker");
    check(flow_delivered[FLOW_F] == 3, $sformatf(
          "flow F delivered %0d of 3 packets", flow_delivered[FLOW_F]));
  endtask

  // A SAQ whose parent is an empty but blocked SAQ must start blocked.
  task automatic test_nested_marker();
    prefix_t prefix_g;
    prefix_t prefix_f1;
    prefix_t prefix_f2;
    $display("cycle %0d: nested marker", cycle);
    prefix_g = make_prefix(flow_route[FLOW_G], 1);
    prefix_f1 = make_prefix(flow_route[FLOW_F], 1);
    prefix_f2 = make_prefix(flow_route[FLOW_F], 2);
    flow_delivered = '{default: 0};
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    ltx_on = 1'b0;
    wait_cycles(5);
    grant_now(FLOW_G, 4, 1);
    grant_now(FLOW_G, 4, 1);
    grant_now(FLOW_F, 4, 3);
    wait_cycles(60);
    xoff(prefix_g);
    wait_cycles(10);
    xoff(prefix_f1);
    wait_cycles(10);
    xon(prefix_f1);
    wait_cycles(10);
    xoff(prefix_f2);
    wait_cycles(10);
    xon(prefix_f2);
    grant_now(FLOW_F, 4, 3);
    grant_now(FLOW_F, 4, 3);
    check(room.cam_valid != '0 && packets[last_grant].queue != 0,
          "flow F not classified into the nested SAQ");
    ltx_on = 1'b1;
    wait_cycles(300);
    check(flow_delivered[FLOW_F] == 0, $sformatf(
          "%0d packets of flow F overtook its packet in the normal queue", flow_delivered[FLOW_F]));
    xon(prefix_g);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("nested marker");
    check(flow_delivered[FLOW_F] == 3, $sformatf(
          "flow F delivered %0d of 3 packets", flow_delivered[FLOW_F]));
  endtask

  // Input A fills a SAQ in Xoff and is named. Input B keeps sending into it and must be named
  // too.
  task automatic test_notify_repeat();
    localparam int INPUT_A = 1;
    localparam int INPUT_B = 6;
    prefix_t prefix_f;
    int named_b;
    int waited;
    $display("cycle %0d: internal XOFF for every sender", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    xoff(prefix_f);
    wait_cycles(10);
    xoff_named = '{default: 0};
    grant_now(FLOW_F, 16, INPUT_A);
    grant_now(FLOW_F, 16, INPUT_A);
    waited = 0;
    while (xoff_named[INPUT_A] == 0 && waited < NOTE_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(xoff_named[INPUT_A] > 0, "no internal XOFF naming input A");
    named_b = xoff_named[INPUT_B];
    grant_now(FLOW_F, 16, INPUT_B);
    grant_now(FLOW_F, 16, INPUT_B);
    waited = 0;
    while (xoff_named[INPUT_B] == named_b && waited < NOTE_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(xoff_named[INPUT_B] > named_b, "input B kept sending and was never named");
    $display("internal XOFFs naming input A: %0d, input B: %0d", xoff_named[INPUT_A],
             xoff_named[INPUT_B]);
    xon(prefix_f);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("notify repeat");
    wait_cycles(50);
    check(xoff_left() == 0, "internal XOFF without its XON");
  endtask

  // PICK ORDER
  // The normal queue and an isolation queue both hold four packets when the transmitter's room
  // opens, so the pick must take them round robin and both must send within the first four.
  task automatic test_pick_round_robin();
    prefix_t prefix_f;
    int k;
    int from_saq;
    int from_normal;
    $display("cycle %0d: pick order of the normal queue and an isolation queue", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    xoff(prefix_f);
    wait_cycles(10);
    k = entry_of(prefix_f);
    check(k >= 0, "no isolation queue for the Xoff prefix");
    credit_cap = 0;
    for (int n = 0; n < 4; n++) begin
      grant_now(FLOW_G, 4, 3);
      grant_now(FLOW_F, 4, 2);
    end
    xon(prefix_f);
    wait_cycles(20);
    departed_queue.delete();
    log_departures = 1'b1;
    credit_cap = (1 << CRED_W) - 1;
    drain("pick order");
    log_departures = 1'b0;
    from_saq = 0;
    from_normal = 0;
    for (int i = 0; i < 4 && i < departed_queue.size(); i++) begin
      if (departed_queue[i] == 0) from_normal++;
      else if (departed_queue[i] == k + 1) from_saq++;
    end
    check(departed_queue.size() == 8 && from_normal >= 1 && from_saq >= 1, $sformatf(
          "%0d packets sent, the first four %0d from the normal queue and %0d from SAQ %0d",
          departed_queue.size(),
          from_normal,
          from_saq,
          k + 1
          ));
    cfg.refresh_cycles <= 16'(REFRESH);
  endtask

  // A port reset while a packet streams, a packet of the old grants arriving in the first
  // cycle after the reset, then a grant in the first ready cycle.
  task automatic test_reset_mid_packet();
    int waited;
    $display("cycle %0d: port reset in mid-packet", cycle);
    ready_rate = 20;
    grant_now(FLOW_F, 32, 2);
    waited = 0;
    while (!(out_open && out_count >= 4) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(out_open, "no packet streaming before the reset");
    xbar_hold = 1'b1;
    grant_now(FLOW_G, 8, 3);
    grant_now(FLOW_H, 8, 4, 1'b1);
    grant_now(FLOW_G, 2, 3);
    port_reset(12, 1'b1);
    ready_rate = 70;
    first_grant_after_reset(FLOW_F);
    grant_now(FLOW_G, 5, 1);
    drain("reset mid-packet");
  endtask

  // A head that fits the credits but not the replay room, or the other way round, must wait.
  // Each one starts when its room is given, exactly as large as the packet.
  task automatic test_room();
    int offers_before;
    $display("cycle %0d: transmitter room", cycle);
    ready_rate  = 100;
    credit_rate = 100;
    for (int round = 0; round < 2; round++) begin
      if (round == 0) replay_cap = 8;
      else credit_cap = 3;
      wait_cycles(60);
      offers_before = offers[FLOW_G];
      grant_now(FLOW_G, 16, 1);
      wait_cycles(200);
      check(offers[FLOW_G] == offers_before, $sformatf(
            "packet of 4 cells and 17 words offered with room for %0d cells and %0d words",
            room_cells,
            room_words
            ));
      replay_cap = 17;
      credit_cap = 4;
      wait_cycles(100);
      check(offers[FLOW_G] == offers_before + 1, "packet not started when its room was given");
      replay_cap = REPLAY_WORDS;
      credit_cap = (1 << CRED_W) - 1;
      drain("room");
    end
    ready_rate  = 70;
    credit_rate = 30;
  endtask

  // HEAD-OF-QUEUE TIMEOUT
  // Heads that cannot start are discarded one after another, each after HOL_TIMEOUT cycles.
  function automatic int entry_of(input prefix_t p);
    for (int k = 0; k < NSAQ; k++) begin
      if (room.cam_valid[k] && room.cam_entry[k] == p) return k;
    end
    return -1;
  endfunction

  task automatic hol_expect(input int seqs[$], input int timeout, input int queue);
    int start;
    int hol_before;
    int drops_before;
    int waited;
    bit all_seen;
    hol_before = err_count[ERR_HOL_TIMEOUT];
    drops_before = drop_events;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      all_seen = 1'b1;
      foreach (seqs[i]) all_seen &= reported.exists(seqs[i]);
    end while (!all_seen && waited < (seqs.size() + 1) * (timeout + 50));
    wait_cycles(4);
    foreach (seqs[i]) begin
      check(reported.exists(seqs[i]), $sformatf(
            "head %0d of queue %0d never timed out", seqs[i], queue));
      if (reported.exists(seqs[i])) begin
        start = (i == 0) ? beat_cycle[seqs[0]] : report_cycle[seqs[i-1]];
        check(
            report_cycle[seqs[i]] - start >= timeout && report_cycle[seqs[i]] - start
              <= timeout + 16,
            $sformatf(
            "head %0d of queue %0d discarded %0d cycles after it became the head",
            seqs[i],
            queue,
            report_cycle[seqs[i]] - start
            ));
      end
    end
    check(err_count[ERR_HOL_TIMEOUT] - hol_before == seqs.size(), $sformatf(
          "%0d timeout events for %0d heads", err_count[ERR_HOL_TIMEOUT] - hol_before, seqs.size()
          ));
    check(err_last_addr[ERR_HOL_TIMEOUT] == queue, $sformatf(
          "timeout event names queue %0d", err_last_addr[ERR_HOL_TIMEOUT]));
    check(drop_events - drops_before == seqs.size(), $sformatf(
          "%0d counted drops for %0d timeouts", drop_events - drops_before, seqs.size()));
  endtask

  task automatic test_hol_normal();
    localparam int TIMEOUT = 200;
    int seqs[$];
    $display("cycle %0d: head-of-queue timeout, normal queue", cycle);
    expect_ras = 1'b1;
    cfg.hol_timeout <= 16'(TIMEOUT);
    credit_cap = 0;
    wait_cycles(5);
    for (int n = 0; n < 3; n++) begin
      grant_now(FLOW_G, 8, 1);
      packets[last_grant].may_drop = 1'b1;
      seqs.push_back(last_grant);
    end
    hol_expect(seqs, TIMEOUT, 0);
    wait_cycles(DISCARD_RETURN);
    check(owed[0] == 0, $sformatf("timed-out heads still hold %0d cells", owed[0]));
    credit_cap = (1 << CRED_W) - 1;
    cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
    drain("timeout, normal queue");
    expect_ras = 1'b0;
  endtask

  // Heads of a SAQ in Xoff time out while the normal queue keeps sending. The discards count as
  // dequeues, so the SAQ is released after its XON.
  task automatic test_hol_saq();
    localparam int TIMEOUT = 300;
    prefix_t prefix_f;
    int seqs[$];
    int k;
    int delivered_g;
    int waited;
    $display("cycle %0d: head-of-queue timeout, isolation queue in Xoff", cycle);
    expect_ras = 1'b1;
    flow_delivered = '{default: 0};
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    cfg.hol_timeout <= 16'(TIMEOUT);
    xoff(prefix_f);
    wait_cycles(10);
    k = entry_of(prefix_f);
    check(k >= 0, "no isolation queue for the Xoff prefix");
    for (int n = 0; n < 2; n++) begin
      grant_now(FLOW_F, 8, 2);
      packets[last_grant].may_drop = 1'b1;
      seqs.push_back(last_grant);
      grant_now(FLOW_G, 8, 3);
    end
    hol_expect(seqs, TIMEOUT, k + 1);
    check(flow_delivered[FLOW_G] == 2, $sformatf(
          "normal queue sent %0d of 2 packets meanwhile", flow_delivered[FLOW_G]));
    xon(prefix_f);
    waited = 0;
    while (k >= 0 && room.cam_valid[k] && waited < NOTE_CYCLES + 100) begin
      @(posedge clk);
      waited++;
    end
    check(k >= 0 && !room.cam_valid[k], "isolation queue not released after its heads timed out");
    cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("timeout, isolation queue");
    expect_ras = 1'b0;
  endtask

  // A head gets its room in the cycle in which its timer expires. The start wins.
  task automatic test_hol_start_wins();
    localparam int TIMEOUT = 150;
    int hol_before;
    int drops_before;
    bit met;
    $display("cycle %0d: start and timeout in one cycle", cycle);
    expect_ras = 1'b1;
    flow_delivered = '{default: 0};
    hol_before = err_count[ERR_HOL_TIMEOUT];
    drops_before = drop_events;
    cfg.hol_timeout <= 16'(TIMEOUT);
    credit_cap = 0;
    ready_rate = 100;
    wait_cycles(5);
    grant_now(FLOW_G, 8, 1);
    // The head select sees the transmitter's room a cycle late, so the credits come in the
    // cycle before the timer expires.
    do @(negedge clk); while (dut.u_dequeue.u_pick.u_hol.timer[0] != 16'(TIMEOUT - 1));
    credit_cap = (1 << CRED_W) - 1;
    @(negedge clk);
    #1;
    met = dut.hol_expired[0] && dut.u_dequeue.u_pick.send_ok[0] && dut.u_dequeue.u_pick.pick_valid
        && dut.u_dequeue.u_pick.pick_onehot[0] && !dut.u_dequeue.u_pick.discard_ok[0];
    check(met, "the timeout and the start did not meet in one cycle");
    wait_cycles(100);
    check(flow_delivered[FLOW_G] == 1, "head that started at its timeout was not sent");
    check(err_count[ERR_HOL_TIMEOUT] == hol_before, "timeout reported for a head that started");
    check(drop_events == drops_before, "drop counted for a head that started");
    cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
    ready_rate = 70;
    drain("start at timeout");
    expect_ras = 1'b0;
  endtask

  // CAM PARITY
  int ready_low = 0;
  bit watch_ready = 1'b0;
  int xon_bus_cycle = -1;
  prefix_t xon_watch;

  always @(posedge clk) begin
    if (watch_ready && !room.ready) ready_low++;
    if (notify.valid && notify.ready && notify.xon && notify.prefix == xon_watch) begin
      xon_bus_cycle = cycle;
    end
  end

  // COPY FLIPS
  // The CAM and the overflow table write their copies in always_ff, so a flip is forced and
  // released at once. The copies then keep the flipped value until the design writes them again.
  typedef logic [$bits(prefix_t):0] copy_word_t;  // parity above the prefix
  copy_word_t [1:0][NSAQ-1:0] cam_copies;
  copy_word_t [1:0][NOVF-1:0] ovf_copies;

  task automatic flip_cam_copy(input int copy, input int k, input int bit_index);
    cam_copies = dut.u_saq.u_cam.copy_q;
    cam_copies[copy][k][bit_index] = ~cam_copies[copy][k][bit_index];
    force dut.u_saq.u_cam.copy_q = cam_copies;
    release dut.u_saq.u_cam.copy_q;
  endtask

  task automatic flip_ovf_copy(input int copy, input int slot, input int bit_index);
    ovf_copies = dut.u_saq.u_iso.ovf_copy_q;
    ovf_copies[copy][slot][bit_index] = ~ovf_copies[copy][slot][bit_index];
    force dut.u_saq.u_iso.ovf_copy_q = ovf_copies;
    release dut.u_saq.u_iso.ovf_copy_q;
  endtask

  task automatic flip_cam(input int copy, input int k, input int bit_index);
    @(negedge clk);
    flip_cam_copy(copy, k, bit_index);
  endtask

  // One copy of an entry in use is flipped, then one bit of the other copy. Each is repaired
  // and reported, and the output never refuses a grant.
  task automatic test_cam_repair();
    prefix_t prefix_f;
    int k;
    int parity_before;
    int lost_before;
    $display("cycle %0d: CAM parity, one copy", cycle);
    expect_ras = 1'b1;
    prefix_f   = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    xoff(prefix_f);
    wait_cycles(10);
    xon(prefix_f);
    grant_now(FLOW_F, 8, 2);
    k = entry_of(prefix_f);
    check(k >= 0, "no isolation queue for the prefix");
    parity_before = err_count[ERR_CAM_PARITY];
    lost_before = err_count[ERR_CAM_LOST];
    ready_low = 0;
    watch_ready = 1'b1;
    for (int copy = 0; copy < 2; copy++) begin
      flip_cam(copy, k, $urandom_range(34));
      for (int n = 0; n < 3; n++) grant_now(n % 2 ? FLOW_G : FLOW_F, 8, 2);
      wait_cycles(10);
      check(err_count[ERR_CAM_PARITY] - parity_before == copy + 1, $sformatf(
            "%0d parity events after %0d flips", err_count[ERR_CAM_PARITY] - parity_before, copy + 1
            ));
      check(err_last_addr[ERR_CAM_PARITY] == k, "parity event names another entry");
      check(dut.u_saq.u_cam.copy_q[0][k] == dut.u_saq.u_cam.copy_q[1][k], "copy not repaired");
      check(room.cam_valid[k] && room.cam_entry[k] == prefix_f, "entry changed by the repair");
    end
    watch_ready = 1'b0;
    check(ready_low == 0, $sformatf("output refused grants for %0d cycles", ready_low));
    check(err_count[ERR_CAM_LOST] == lost_before, "a repaired entry reported lost");
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("CAM parity, one copy");
    expect_ras = 1'b0;
  endtask

  // Both copies of a SAQ in Xoff and in internal Xoff fail, or one copy takes two flips that its
  // parity cannot see. Its Xoff is given up, it drains while the output takes no grants, its XON
  // goes out, and only then is it freed.
  task automatic test_cam_lost(input bit same_copy);
    prefix_t prefix_f;
    int k;
    int lost_before;
    int parity_before;
    int lost_cycle;
    int free_cycle;
    int waited;
    $display("cycle %0d: CAM parity, %s", cycle,
             same_copy ? "two flips in one copy" : "both copies");
    expect_ras = 1'b1;
    flow_delivered = '{default: 0};
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    xoff(prefix_f);
    wait_cycles(10);
    k = entry_of(prefix_f);
    check(k >= 0, "no isolation queue for the prefix");
    for (int n = 0; n < 3; n++) begin
      grant_now(FLOW_F, 16, 2 + n);
      grant_now(FLOW_G, 8, 1);
    end
    wait_cycles(40);
    check(k >= 0 && note[k].in_xoff, "isolation queue not in internal Xoff before the fault");
    xon_watch = extend(prefix_f);
    xon_bus_cycle = -1;
    lost_before = err_count[ERR_CAM_LOST];
    parity_before = err_count[ERR_CAM_PARITY];
    begin
      int first_bit;
      int second_bit;
      first_bit  = $urandom_range(34);
      second_bit = (first_bit + $urandom_range(34, 1)) % 35;
      flip_cam(0, k, first_bit);
      flip_cam_copy(same_copy ? 0 : 1, k, second_bit);
    end
    foreach (xoffs[i]) if (xoffs[i].prefix == prefix_f) xoffs[i].active = 1'b0;
    lost_cycle = cycle;
    wait_cycles(3);
    check(!room.ready, "output still takes grants with a lost entry");
    check(obs.out_lost[k], "lost entry not observed");
    waited = 0;
    while (room.cam_valid[k] && waited < 3000) begin
      @(posedge clk);
      check(!room.ready, "output took grants before the lost entry was freed");
      waited++;
    end
    free_cycle = cycle;
    check(!room.cam_valid[k], "lost entry never freed");
    check(flow_delivered[FLOW_F] == 3, $sformatf(
          "lost isolation queue delivered %0d of 3 packets", flow_delivered[FLOW_F]));
    check(xon_bus_cycle >= lost_cycle && xon_bus_cycle < free_cycle, $sformatf(
          "internal XON at cycle %0d, entry lost at %0d and freed at %0d",
          xon_bus_cycle,
          lost_cycle,
          free_cycle
          ));
    wait_cycles(3);
    check(room.ready, "output not ready after the lost entry was freed");
    check(err_count[ERR_CAM_LOST] - lost_before == 1, $sformatf(
          "%0d lost events", err_count[ERR_CAM_LOST] - lost_before));
    check(err_last_addr[ERR_CAM_LOST] == k, "lost event names another entry");
    check(err_count[ERR_CAM_PARITY] == parity_before, "parity event for a lost entry");
    for (int n = 0; n < 3; n++) grant_now(FLOW_F, 8, 2);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("CAM parity, both copies");
    check(flow_delivered[FLOW_F] == 6, "flow lost packets after the entry was freed");
    expect_ras = 1'b0;
  endtask

  // An overflow entry holds a prefix in Xoff. One flipped copy is repaired and the hold stays.
  // Both copies flipped retire the entry and release the hold.
  task automatic test_ovf_parity();
    prefix_t prefix_p;
    int slot;
    int offers_before;
    int parity_before;
    int lost_before;
    $display("cycle %0d: overflow table parity", cycle);
    expect_ras = 1'b1;
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    for (int f = 0; f < NSAQ; f++) xoff(make_prefix(flow_route[f], 3));
    prefix_p = make_prefix(flow_route[FLOW_H], 3);
    xoff(prefix_p);
    wait_cycles(10);
    slot = -1;
    for (int i = 0; i < NOVF; i++) if (dut.u_saq.u_iso.ovf_valid[i]) slot = i;
    check(slot >= 0 && dut.ovf_entry[slot] == prefix_p, "prefix not in the overflow table");
    grant_now(FLOW_H, 8, 4);
    wait_cycles(30);
    offers_before = offers[FLOW_H];
    parity_before = err_count[ERR_CAM_PARITY];
    lost_before   = err_count[ERR_CAM_LOST];
    @(negedge clk);
    flip_ovf_copy(0, slot, $urandom_range(34));
    wait_cycles(30);
    check(err_count[ERR_CAM_PARITY] - parity_before == 1, "overflow repair not reported");
    check(err_last_addr[ERR_CAM_PARITY] == 8 + slot, "overflow repair names another entry");
    check(dut.u_saq.u_iso.ovf_copy_q[0][slot] == dut.u_saq.u_iso.ovf_copy_q[1][slot],
          "overflow copy not repaired");
    check(offers[FLOW_H] == offers_before, "packet offered while its overflow entry holds it");
    @(negedge clk);
    flip_ovf_copy(0, slot, $urandom_range(34));
    flip_ovf_copy(1, slot, $urandom_range(34));
    foreach (xoffs[i]) if (xoffs[i].prefix == prefix_p) xoffs[i].active = 1'b0;
    wait_cycles(60);
    check(err_count[ERR_CAM_LOST] - lost_before == 1, "retired overflow entry not reported");
    check(err_last_addr[ERR_CAM_LOST] == 8 + slot, "retired overflow entry named wrongly");
    check(!dut.u_saq.u_iso.ovf_valid[slot], "overflow entry with two bad copies kept");
    check(offers[FLOW_H] > offers_before, "hold kept after the overflow entry was retired");
    all_xon();
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("overflow parity");
    wait_cycles(50);
    check(room.cam_valid == '0, "CAM entries left after the overflow parity test");
    expect_ras = 1'b0;
  endtask

  // The CAM has free entries, but each slot still owes its internal XON after a port reset, so
  // none can be given out. An XOFF must then go to the overflow table and hold its packets.
  task automatic test_free_entry_unusable();
    prefix_t prefix_p;
    prefix_t prefix_q;
    int refused_before;
    int offers_before;
    bit found;
    $display("cycle %0d: XOFF with free CAM entries that cannot be used", cycle);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    for (int f = 0; f < NFLOW; f += 2) xoff(make_prefix(flow_route[f], 1));
    wait_cycles(10);
    notify_on = 1'b0;
    for (int f = 0; f < NFLOW; f += 2) begin
      grant_now(f, 16, 1);
      grant_now(f, 16, 1);
    end
    wait_cycles(20);
    port_reset(4);
    while (!room.ready) @(posedge clk);
    check(room.cam_valid == '0 && dut.u_saq.notify_busy == '1,
          "precondition: every free entry still owes its XON");
    refused_before = refused_events;
    prefix_p = make_prefix(flow_route[1], 2);
    xoff(prefix_p);
    wait_cycles(10);
    check(room.cam_valid == '0, "entry allocated while its slot still owes an XON");
    check(refused_events - refused_before == 1, "XOFF without a usable entry not reported");
    found = 1'b0;
    for (int i = 0; i < NOVF; i++)
      found |= dut.u_saq.u_iso.ovf_valid[i] && dut.ovf_entry[i] == prefix_p;
    check(found, "XOFF without a usable entry not in the overflow table");
    offers_before = offers[1];
    grant_now(1, 8, 5);
    wait_cycles(80);
    check(offers[1] == offers_before, "packet for the overflow prefix offered");
    notify_on = 1'b1;
    wait_cycles(60);
    prefix_q = make_prefix(flow_route[3], 2);
    xoff(prefix_q);
    wait_cycles(10);
    check(entry_of(prefix_q) >= 0, "entry not allocated once the XONs went out");
    all_xon();
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("free entry unusable");
    wait_cycles(50);
    check(room.cam_valid == '0, "CAM entries left after the unusable-entry test");
  endtask

  // BUFFER FAULT
  // The buffer reports a fault while a packet streams, with older packets of flow F in the
  // normal queue and newer ones in a SAQ that waits for them behind its marker. Every packet in
  // the output is dropped and reported, the packet being sent ends bad, and the CAM and Xoff
  // state stay. The marker must clear and the SAQ be released, so the purge moved the counts.
  task automatic test_flush();
    prefix_t prefix_f;
    logic [NSAQ-1:0] valid_before;
    logic [NSAQ-1:0] xoff_before;
    int flush_before;
    int stat_before;
    int obs_before;
    int waited;
    int low;
    int k;
    $display("cycle %0d: buffer fault", cycle);
    expect_ras = 1'b1;
    prefix_f   = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    ready_rate = 10;
    grant_now(FLOW_G, MAX_PLEN, 1);
    for (int n = 0; n < 4; n++) grant_now(FLOW_F, 8, 2);
    waited = 0;
    while (!(dut.words_left > 8 && dut.u_stream.cur_open) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    xoff(prefix_f);
    wait_cycles(10);
    k = entry_of(prefix_f);
    check(k >= 0, "no isolation queue for the prefix");
    for (int n = 0; n < 2; n++) grant_now(FLOW_F, 8, 3);
    wait_cycles(10);
    check(k >= 0 && dut.blocked[k+1], "isolation queue not behind its marker before the fault");
    check(dut.words_left > 3, "no packet streaming at the fault");
    valid_before = room.cam_valid;
    xoff_before  = dut.xoff;
    flush_before = err_count[ERR_FLUSH_DROP];
    stat_before  = drop_events;
    obs_before   = obs_drops;
    foreach (packets[s]) begin
      packets[s].may_drop = 1'b1;
      packets[s].faulted  = 1'b1;
    end
    @(negedge clk);
    force dut.buffer_fault = 1'b1;
    @(negedge clk);
    release dut.buffer_fault;
    wait_cycles(2);
    check(room.cam_valid == valid_before && dut.xoff == xoff_before,
          "CAM or Xoff state lost in the flush");
    low = 0;
    while (!room.ready && low < 3000) begin
      @(posedge clk);
      low++;
    end
    check(room.ready, "output never ready after the fault");
    ready_rate = 70;
    wait_cycles(40);
    $display("buffer fault: %0d packets reported, %0d counted, ready after %0d cycles",
             obs_drops - obs_before, drop_events - stat_before, low);
    check(err_count[ERR_FLUSH_DROP] - flush_before == 1, "flush event not reported once");
    check(obs_drops - obs_before == 7, $sformatf(
          "%0d packets reported lost in the flush, expected 7", obs_drops - obs_before));
    check(drop_events - stat_before == obs_drops - obs_before, "flush drops not counted");
    check(k >= 0 && !dut.blocked[k+1], "marker not cleared by the purge");
    xon(prefix_f);
    granting = 1'b1;
    wait_cycles(300);
    granting = 1'b0;
    all_xon();
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("buffer fault");
    wait_cycles(NOTE_CYCLES);
    check(room.cam_valid == '0, "isolation queue not released after the flush");
    check(faulted_bad > 0, "the packet being sent did not end bad");
    expect_ras = 1'b0;
  endtask

  // LINE RATE
  // A backlog in the normal queue is sent to a transmitter that takes a word every cycle, then
  // to one that frames every packet. From the first header to the last word, every cycle in
  // which the transmitter could take a word must carry one.
  int line_idle = -1;
  int line_words = 0;
  int line_cycles = 0;
  bit line_on = 1'b0;

  always @(posedge clk) begin
    if (line_on && line_words > 0) line_cycles++;
    if (line_on) begin
      if (pkt.valid && pkt.ready) line_words++;
      else if (line_words > 0 && (!framing || frame != FRAME_END) && !(framing
          && frame == FRAME_IDLE && pkt.valid && pkt.sop)) begin
        line_idle++;
      end
    end
  end

  task automatic test_line_rate();
    string kinds[3] = '{"minimum", "maximum", "mixed"};
    $display("cycle %0d: line rate", cycle);
    credit_rate = 100;
    gap_rate = 0;
    beat_wait_lo = 0;
    beat_wait_hi = 0;
    for (int run = 0; run < 6; run++) begin
      int kind;
      int cells;
      int sent;
      int expect_words;
      kind = run % 3;
      framing = (run >= 3);
      ltx_on = 1'b0;
      wait_cycles(4);
      cells = 0;
      sent = 0;
      expect_words = 0;
      while (1) begin
        int len;
        len = (kind == 0) ? 1 : (kind == 1) ? MAX_PLEN : $urandom_range(MAX_PLEN, 1);
        if (cells + int'(cells_of(plen_t'(len))) > OUT_NQ_ALLOW_CELLS) break;
        cells += int'(cells_of(plen_t'(len)));
        expect_words += 1 + len;
        grant_now(FLOW_G, len, 1);
        sent++;
      end
      while (xbar_order.size() > 0 || pending_grants > 0) @(posedge clk);
      wait_cycles(20);
      line_idle = 0;
      line_words = 0;
      line_cycles = 0;
      ready_rate = 100;
      ltx_on = 1'b1;
      line_on = 1'b1;
      while (line_words < expect_words && line_idle < 10000) @(posedge clk);
      line_on = 1'b0;
      $display("line rate, %s packets, %s: %0d packets, %0d words in %0d cycles, %0d idle cycles",
               kinds[kind], framing ? "framed" : "every cycle", sent, line_words, line_cycles,
               line_idle);
      check(line_idle == 0, $sformatf(
            "%s packets: %0d idle cycles in a backlog of %0d words",
            kinds[kind],
            line_idle,
            expect_words
            ));
      check(!framing || line_cycles == expect_words + 2 * sent - 3, $sformatf(
            "%s packets framed: %0d cycles for %0d words and %0d packets",
            kinds[kind],
            line_cycles,
            expect_words,
            sent
            ));
      drain("line rate");
    end
    framing = 1'b0;
    beat_wait_lo = 3;
    beat_wait_hi = 6;
    gap_rate = 20;
    ready_rate = 70;
    credit_rate = 30;
  endtask

  // BACK TO BACK UNDER CUT-THROUGH
  // Grants are paced so that packets reach the output while earlier ones are still being sent.
  // Whenever the transmitter is idle between packets, no packet may wait whose header beat
  // arrived OFFER_CYCLES or more cycles before and that credits and replay room cover.
  bit back_to_back_on = 1'b0;
  int back_to_back_waits = 0;
  int back_to_back_idle = 0;
  bit between;

  assign between = framing ? (frame == FRAME_IDLE && !(pkt.valid && pkt.sop))
      : (!out_open && !pkt.valid);

  always @(posedge clk) begin
    if (back_to_back_on && between) begin
      back_to_back_idle++;
      foreach (packets[s]) begin
        int cells;
        int words;
        int age;
        cells = int'(cells_of(packets[s].hdr.len));
        words = int'(packets[s].hdr.len) + 1;
        age   = beat_cycle.exists(s) ? cycle - beat_cycle[s] : -1;
        if (!packets[s].started && age >= OFFER_CYCLES && cells <= room_cells
            && words <= room_words) begin
          back_to_back_waits++;
          break;
        end
      end
    end
  end

  task automatic test_back_to_back();
    string kinds[3] = '{"minimum", "maximum", "mixed"};
    $display("cycle %0d: back to back under cut-through", cycle);
    credit_rate = 100;
    gap_rate = 0;
    beat_wait_lo = 0;
    beat_wait_hi = 0;
    ready_rate = 100;
    for (int run = 0; run < 6; run++) begin
      int kind;
      int count;
      int start_cycle;
      kind = run % 3;
      framing = (run >= 3);
      count = (kind == 0) ? 200 : (kind == 1) ? 30 : 80;
      beat_cycle.delete();
      back_to_back_waits = 0;
      back_to_back_idle = 0;
      back_to_back_on = 1'b1;
      start_cycle = cycle;
      for (int n = 0; n < count; n++) begin
        int len;
        int waiting;
        len = (kind == 0) ? 1 : (kind == 1) ? MAX_PLEN : $urandom_range(MAX_PLEN, 1);
        do begin
          @(posedge clk);
          waiting = 0;
          foreach (packets[s]) waiting += !packets[s].started;
        end while (waiting >= 2);
        grant_now(FLOW_G, len, 1);
      end
      while (xbar_order.size() > 0 || pending_grants > 0) @(posedge clk);
      drain("back to back");
      back_to_back_on = 1'b0;
      $display("back to back, %s packets, %s: %0d packets in %0d cycles, %0d idle between packets",
               kinds[kind], framing ? "framed" : "every cycle", count, cycle - start_cycle,
               back_to_back_idle);
      check(back_to_back_waits == 0, $sformatf(
            "%s packets: link idle for %0d cycles while a packet waited",
            kinds[kind],
            back_to_back_waits
            ));
    end
    framing = 1'b0;
    beat_wait_lo = 3;
    beat_wait_hi = 6;
    gap_rate = 20;
    ready_rate = 70;
    credit_rate = 30;
  endtask

  // PHASES
  // TWO-PHASE CAM CHANGES
  // An entry is freed only at the end of a cycle in which the output shows its change flag and
  // no grant into it arrives. The allocator withdraws against the flag from the next cycle, so
  // it never grants into a freed entry. A freed entry must also have nothing owed. A port reset
  // clears the CAM without the flag.
  logic [NSAQ-1:0] last_cam_valid = '0;
  bit last_cam_change = 1'b0;
  bit last_port_rst = 1'b0;
  int unannounced_frees = 0;
  int frees_seen = 0;
  int grants_in_change = 0;  // grants in a cycle that shows a CAM change

  always @(posedge clk) begin
    if (rst_n && !cfg.port_rst[PORT] && !last_port_rst) begin
      for (int k = 0; k < NSAQ; k++) begin
        if (last_cam_valid[k] && !room.cam_valid[k]) begin
          frees_seen++;
          if (!last_cam_change) unannounced_frees++;
          check(last_cam_change, $sformatf(
                "SAQ %0d freed without the change flag a cycle ahead", k + 1));
          check(owed[k+1] == 0, $sformatf("SAQ %0d freed with %0d cells owed", k + 1, owed[k+1]));
        end
      end
      if (room.cam_change && room.grant_valid) grants_in_change++;
    end
    last_cam_valid  <= room.cam_valid;
    last_cam_change <= room.cam_change;
    last_port_rst   <= cfg.port_rst[PORT];
  end

  // T1: grants against a release, a new SAQ and a buffer flush
  // The SAQ of flow F drains and is released while grants of flow F arrive at every cycle offset
  // around the release. Then the XOFF that makes the SAQ arrives at every offset around grants
  // into its parent, and a buffer fault at every offset after a grant.
  task automatic test_grant_release();
    prefix_t prefix_f;
    int k;
    int released = 0;
    int kept = 0;
    int frees_before;
    $display("cycle %0d: grants against release, new SAQ and flush", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    frees_before = frees_seen;
    ready_rate = 100;
    for (int offset = 0; offset < 10; offset++) begin
      xoff(prefix_f);
      wait_cycles(8);
      k = entry_of(prefix_f);
      check(k >= 0, "no SAQ for flow F");
      grant_now(FLOW_F, 1, 2);
      check(packets[last_grant].queue == oq_t'(k + 1), "flow F not in its SAQ");
      wait_cycles(20);
      xon(prefix_f);
      do @(posedge clk); while (!(pkt.valid && pkt.ready && pkt.sop));
      wait_cycles(offset);
      grant_now(FLOW_F, 1, 3);
      grant_now(FLOW_F, 1, 3);
      if (packets[last_grant].queue == oq_t'(k + 1)) kept++;
      else released++;
      wait_cycles(40);
    end
    $display("release sweep: %0d grants kept the SAQ, %0d found it released", kept, released);
    check(frees_seen > frees_before, "no SAQ was released in the sweep");
    check(grants_in_change > 0, "no grant arrived in a cycle that shows a CAM change");
    drain("grant against release");
    wait_cycles(NOTE_CYCLES);

    for (int offset = 0; offset < 6; offset++) begin
      fork
        begin
          wait_cycles(offset);
          xoff(prefix_f);
        end
        begin
          for (int n = 0; n < 6; n++) grant_now(FLOW_F, 2, 4);
        end
      join
      wait_cycles(10);
      grant_now(FLOW_F, 2, 4);
      check(packets[last_grant].queue != 0, "flow F not in its new SAQ");
      xon(prefix_f);
      drain("grant against new SAQ");
      wait_cycles(NOTE_CYCLES);
    end
    check(room.cam_valid == '0, "SAQ left after the new-SAQ sweep");

    expect_ras = 1'b1;
    for (int offset = 0; offset < 4; offset++) begin
      grant_now(FLOW_G, 4, 1);
      if (offset > 0) wait_cycles(offset - 1);
      foreach (packets[s]) begin
        packets[s].may_drop = 1'b1;
        packets[s].faulted  = 1'b1;
      end
      @(negedge clk);
      force dut.buffer_fault = 1'b1;
      @(negedge clk);
      release dut.buffer_fault;
      while (!room.ready) @(posedge clk);
      drain("grant against flush");
    end
    expect_ras = 1'b0;
    ready_rate = 70;
  endtask

  // T5: the Xoff hold comes before the header is offered
  // A header offered to a transmitter that does not take it stays offered through an XOFF on
  // its prefix and goes out when the transmitter takes it. A header granted after the XOFF is
  // not offered until the XON.
  task automatic test_offer_hold();
    prefix_t prefix_f;
    header_t offered;
    bit stayed = 1'b1;
    bit early = 1'b0;
    int delivered_before;
    $display("cycle %0d: Xoff against an offered header", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    flow_delivered = '{default: 0};
    ltx_on = 1'b0;
    grant_now(FLOW_F, 4, 1);
    while (!(pkt.valid && pkt.sop)) @(negedge clk);
    offered = header_t'(pkt.data);
    xoff(prefix_f);
    for (int n = 0; n < 60; n++) begin
      @(negedge clk);
      if (!(pkt.valid && pkt.sop && header_t'(pkt.data) == offered)) stayed = 1'b0;
    end
    check(stayed, "offered header withdrawn or changed after an XOFF on its prefix");
    grant_now(FLOW_F, 4, 1);
    ltx_on = 1'b1;
    delivered_before = flow_delivered[FLOW_F];
    for (int n = 0; n < 200; n++) begin
      header_t seen;
      @(negedge clk);
      seen = header_t'(pkt.data);
      if (pkt.valid && pkt.sop && seen != offered && flow_of(seen.route) == FLOW_F) early = 1'b1;
    end
    check(flow_delivered[FLOW_F] == delivered_before + 1, $sformatf(
          "%0d packets of flow F sent during the XOFF, expected the one offered before it",
          flow_delivered[FLOW_F] - delivered_before
          ));
    check(!early, "header granted after the XOFF offered during it");
    xon(prefix_f);
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("offer hold");
    check(flow_delivered[FLOW_F] == 2, $sformatf(
          "flow F delivered %0d of 2 packets", flow_delivered[FLOW_F]));
  endtask

  // RELEASE AGAINST A LINK XOFF
  // An empty SAQ meets the release conditions in the cycle after its XON is decoded. An XOFF
  // for the same prefix follows the XON after one to six cycles, so that its decode meets the
  // release decision or the free. The XOFF wins, so the prefix must have an entry after every
  // round, kept or allocated again, and at least one round must keep it.
  task automatic test_release_xoff();
    prefix_t prefix_f;
    int kept = 0;
    int released = 0;
    int frees_before;
    $display("cycle %0d: link XOFF against release", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    for (int gap = 1; gap <= 6; gap++) begin
      xoff(prefix_f);
      wait_cycles(20);
      check(entry_of(prefix_f) >= 0, "no SAQ for the XOFF of flow F");
      frees_before = frees_seen;
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type <= CW_XON;
      ctl.cw_body <= '0;
      ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= prefix_f.len;
      ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= prefix_f.prefix;
      foreach (xoffs[i]) if (xoffs[i].prefix == prefix_f) xoffs[i].active = 1'b0;
      for (int n = 1; n < gap; n++) begin
        @(posedge clk);
        ctl.cw_valid <= 1'b0;
      end
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type  <= CW_XOFF;
      @(posedge clk);
      ctl.cw_valid <= 1'b0;
      foreach (xoffs[i]) begin
        if (xoffs[i].prefix == prefix_f) begin
          xoffs[i].sent = cycle;
          xoffs[i].active = 1'b1;
          xoffs[i].refreshed = cycle;
        end
      end
      wait_cycles(20);
      check(entry_of(prefix_f) >= 0, $sformatf(
            "XOFF %0d cycles after the XON left flow F without an entry", gap));
      if (frees_seen == frees_before) kept++;
      else released++;
      xon(prefix_f);
      wait_cycles(NOTE_CYCLES);
      check(entry_of(prefix_f) < 0, $sformatf("SAQ of flow F kept after its XON (gap %0d)", gap));
    end
    $display("XOFF against release: %0d rounds kept the SAQ, %0d released it first", kept, released);
    check(kept > 0, "no XOFF met the release of its SAQ");
  endtask

  // OWED TOGETHER
  // Link XOFFs in consecutive cycles, one control word each.
  task automatic xoff_burst(input prefix_t list[$]);
    foreach (list[n]) begin
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type <= CW_XOFF;
      ctl.cw_body <= '0;
      ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= list[n].len;
      ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= list[n].prefix;
    end
    @(posedge clk);
    ctl.cw_valid <= 1'b0;

    foreach (list[n]) begin
      int found = -1;
      foreach (xoffs[i]) if (xoffs[i].prefix == list[n]) found = i;
      if (found < 0) begin
        xoff_t x;
        x.prefix = list[n];
        x.active = 1'b0;
        xoffs.push_back(x);
        found = xoffs.size() - 1;
      end
      if (!xoffs[found].active || cycle - xoffs[found].refreshed >= 2 * REFRESH) begin
        xoffs[found].sent = cycle;
      end
      xoffs[found].active = 1'b1;
      xoffs[found].refreshed = cycle;
    end
  endtask

  bit log_notify = 1'b0;
  int notify_seen[string];  // events taken while logging, by kind, prefix and input
  int notify_expect[string];

  function automatic string event_key(input bit is_xon, input prefix_t p, input int sender);
    if (is_xon) return $sformatf("XON %0d:%h", p.len, p.prefix);
    return $sformatf("XOFF %0d:%h input %0d", p.len, p.prefix, sender);
  endfunction

  always @(posedge clk) begin
    if (rst_n && log_notify && notify.valid && notify.ready) begin
      notify_seen[event_key(notify.xon, notify.prefix, int'(notify.sender))]++;
    end
  end

  // Grants one packet of flow f into the SAQ of prefix p. A grant that finds the SAQ in
  // internal Xoff after it owes one XOFF naming its input, with the extended link prefix.
  task automatic grant_owed(input int f, input prefix_t p, input int len, input int src);
    int k;
    k = entry_of(p);
    grant_now(f, len, src);
    check(k >= 0 && packets[last_grant].queue == oq_t'(k + 1), $sformatf(
          "flow %0d granted into queue %0d, not the SAQ of its link XOFF", f,
          packets[last_grant].queue));
    if (k >= 0 && note[k].in_xoff) notify_expect[event_key(1'b0, extend(p), src)] = 1;
  endtask

  // Opens the bus and waits for every expected event, then a little longer for repeats. Every
  // event must appear exactly as often as expected and nothing else may appear.
  task automatic notify_compare(input string phase);
    int waited = 0;
    bit complete = 1'b0;
    notify_seen.delete();
    log_notify = 1'b1;
    notify_on  = 1'b1;
    while (!complete && waited < NOTE_CYCLES) begin
      @(posedge clk);
      waited++;
      complete = 1'b1;
      foreach (notify_expect[key]) begin
        if (!notify_seen.exists(key) || notify_seen[key] < notify_expect[key]) complete = 1'b0;
      end
    end
    wait_cycles(40);
    log_notify = 1'b0;
    $display("%s: %0d events expected, %0d kinds seen, last expected after %0d cycles", phase,
             notify_expect.size(), notify_seen.size(), waited);
    notify_match(phase);
  endtask

  task automatic notify_match(input string phase);
    foreach (notify_expect[key]) begin
      int seen;
      seen = notify_seen.exists(key) ? notify_seen[key] : 0;
      check(seen == notify_expect[key], $sformatf(
            "%s: %s seen %0d times within %0d cycles of the bus opening, expected %0d", phase,
            key, seen, NOTE_CYCLES, notify_expect[key]));
    end
    foreach (notify_seen[key]) begin
      check(notify_expect.exists(key), $sformatf(
            "%s: %s seen %0d times, none owed", phase, key, notify_seen[key]));
    end
    notify_expect.delete();
  endtask

  // Several SAQs enter internal Xoff while the notification bus takes nothing, so their XOFFs
  // are owed at the same time, and in the second round a third SAQ also owes its XON. Two
  // inputs are named per SAQ, each granted once in the episode.
  task automatic test_notify_together();
    localparam int FLOW_J = 6;
    prefix_t prefix_f;
    prefix_t prefix_g;
    prefix_t prefix_h;
    prefix_t prefix_j;
    prefix_t burst[$];
    int waited;
    int k_h;
    $display("cycle %0d: internal XOFFs owed together", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    prefix_g = make_prefix(flow_route[FLOW_G], 1);
    prefix_h = make_prefix(flow_route[FLOW_H], 1);
    prefix_j = make_prefix(flow_route[FLOW_J], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    notify_expect.delete();

    // Two SAQs
    burst = {prefix_f, prefix_g};
    xoff_burst(burst);
    wait_cycles(10);
    notify_on = 1'b0;
    wait_cycles(2);
    grant_owed(FLOW_F, prefix_f, 16, 1);
    grant_owed(FLOW_G, prefix_g, 16, 3);
    grant_owed(FLOW_F, prefix_f, 16, 2);
    grant_owed(FLOW_G, prefix_g, 16, 4);
    grant_owed(FLOW_F, prefix_f, 4, 5);
    grant_owed(FLOW_G, prefix_g, 4, 6);
    check(notify_expect.size() == 4, $sformatf(
          "two SAQs: %0d XOFFs owed by the model, expected 4", notify_expect.size()));
    notify_compare("two SAQs");

    all_xon();
    drain("two SAQs");
    waited = 0;
    while (room.cam_valid != '0 && waited < 4 * NOTE_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(room.cam_valid == '0, "SAQs of the first round not released");

    // Four SAQs, one of them leaving
    burst = {prefix_f, prefix_g, prefix_h, prefix_j};
    xoff_burst(burst);
    wait_cycles(10);
    grant_owed(FLOW_H, prefix_h, 16, 7);
    grant_owed(FLOW_H, prefix_h, 16, 0);
    notify_expect.delete();
    wait_cycles(NOTE_CYCLES);

    notify_on = 1'b0;
    wait_cycles(2);
    grant_owed(FLOW_F, prefix_f, 16, 1);
    grant_owed(FLOW_G, prefix_g, 16, 3);
    grant_owed(FLOW_J, prefix_j, 16, 5);
    grant_owed(FLOW_F, prefix_f, 16, 2);
    grant_owed(FLOW_G, prefix_g, 16, 4);
    grant_owed(FLOW_J, prefix_j, 16, 6);
    grant_owed(FLOW_F, prefix_f, 4, 7);
    grant_owed(FLOW_G, prefix_g, 4, 0);
    grant_owed(FLOW_J, prefix_j, 4, 1);
    check(notify_expect.size() == 6, $sformatf(
          "four SAQs: %0d XOFFs owed by the model, expected 6", notify_expect.size()));

    k_h = entry_of(prefix_h);
    check(k_h >= 0, "no SAQ for flow H");
    if (k_h < 0) k_h = 0;
    xon(prefix_h);
    waited = 0;
    while (note[k_h].in_xoff && waited < 4 * NOTE_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(!note[k_h].in_xoff, "SAQ of flow H never left internal Xoff");
    notify_expect[event_key(1'b1, extend(prefix_h), 0)] = 1;
    notify_compare("four SAQs");

    all_xon();
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("owed together");
    wait_cycles(NOTE_CYCLES);
    check(xoff_left() == 0, "internal XOFF without its XON");
  endtask

  // GRANT AGAINST A FREE
  // A SAQ holds a four-cell packet and a two-cell one, and a grant into it lands in the cycle
  // in which the output frees the four-cell packet. In the first round the count passes
  // OUT_XOFF only within that cycle, so nothing is owed and the SAQ is released while the bus
  // takes nothing. In the second round the count after both is OUT_XOFF, so the grant's input
  // is named once and one XON follows.
  task automatic test_grant_meets_free();
    localparam int INPUT_A = 2;
    localparam int INPUT_B = 6;
    localparam int OLDER_CELLS = 4;
    prefix_t prefix_f;
    string phase;
    int k;
    int held;
    int cells;
    int waited;
    $display("cycle %0d: grant against the free of its SAQ", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    for (int round = 0; round < 2; round++) begin
      phase = (round == 0) ? "count over OUT_XOFF within the cycle"
          : "count at OUT_XOFF after the free";
      xoff(prefix_f);
      wait_cycles(10);
      k = entry_of(prefix_f);
      check(k >= 0, "no SAQ for the XOFF of flow F");
      if (k < 0) break;

      // Two packets held by the link Xoff
      notify_on = (round == 1);
      notify_expect.delete();
      notify_seen.delete();
      log_notify = 1'b1;
      grant_now(FLOW_F, 4 * OLDER_CELLS, INPUT_A);
      grant_now(FLOW_F, 8, INPUT_A);
      held = owed[k+1];
      check(held == OLDER_CELLS + 2 && !note[k].in_xoff, $sformatf(
            "%s: SAQ holds %0d cells before the grant, internal Xoff %0d", phase, held,
            note[k].in_xoff));

      // The grant meets the free of the older packet
      xon(prefix_f);
      cells = int'(cfg.out_xoff_cells) - held + ((round == 1) ? OLDER_CELLS : 0);
      grant_now(FLOW_F, 4 * cells, INPUT_B, 1'b0, k + 1);
      check(packets[last_grant].queue == oq_t'(k + 1) && last_free_cells == OLDER_CELLS,
            $sformatf("%s: grant into queue %0d met a free of %0d cells", phase,
                      packets[last_grant].queue, last_free_cells));
      if (round == 1) begin
        notify_expect[event_key(1'b0, extend(prefix_f), INPUT_B)] = 1;
        notify_expect[event_key(1'b1, extend(prefix_f), 0)] = 1;
      end
      drain(phase);

      // Released at once when nothing is owed, after the XON otherwise
      waited = 0;
      while (entry_of(prefix_f) >= 0 && waited < NOTE_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      check(entry_of(prefix_f) < 0, $sformatf("%s: SAQ kept %0d cycles after the drain", phase,
                                              waited));
      // The bus stays open for longer than an owed event may wait, so that the model's own
      // check also fails on an event that it owes and never sees.
      notify_on = 1'b1;
      wait_cycles(NOTE_CYCLES + 40);
      log_notify = 1'b0;
      notify_match(phase);
    end
    cfg.refresh_cycles <= 16'(REFRESH);
    check(xoff_left() == 0, "internal XOFF without its XON");
  endtask

  // OVERFLOW TABLE RACES
  // Link control words in consecutive cycles, any mix of XOFF and XON. The model's Xoff list
  // follows them in order.
  task automatic cw_burst(input cw_type_e kinds[$], input prefix_t list[$]);
    foreach (list[n]) begin
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type <= kinds[n];
      ctl.cw_body <= '0;
      ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= list[n].len;
      ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= list[n].prefix;
    end
    @(posedge clk);
    ctl.cw_valid <= 1'b0;

    foreach (list[n]) begin
      int found = -1;
      foreach (xoffs[i]) if (xoffs[i].prefix == list[n]) found = i;
      if (kinds[n] == CW_XON) begin
        if (found >= 0) xoffs[found].active = 1'b0;
        continue;
      end
      if (found < 0) begin
        xoff_t x;
        x.prefix = list[n];
        x.active = 1'b0;
        xoffs.push_back(x);
        found = xoffs.size() - 1;
      end
      if (!xoffs[found].active || cycle - xoffs[found].refreshed >= 2 * REFRESH) begin
        xoffs[found].sent = cycle;
      end
      xoffs[found].active = 1'b1;
      xoffs[found].refreshed = cycle;
    end
  endtask

  // Overflow entries that hold prefix p, as the observation port shows them
  function automatic int ovf_holding(input prefix_t p);
    int count = 0;
    for (int i = 0; i < NOVF; i++) if (obs.ovf_valid[i] && obs.ovf_prefix[i] == p) count++;
    return count;
  endfunction

  function automatic int ovf_slot_of(input prefix_t p);
    for (int i = 0; i < NOVF; i++) if (obs.ovf_valid[i] && obs.ovf_prefix[i] == p) return i;
    return -1;
  endfunction

  task automatic fill_cam(input int turns);
    for (int f = 0; f < NSAQ; f++) xoff(make_prefix(flow_route[f], turns));
    wait_cycles(10);
    check(room.cam_valid == '1, "precondition: the CAM is full");
  endtask

  task automatic clear_tables(input string phase);
    all_xon();
    cfg.refresh_cycles <= 16'(REFRESH);
    drain(phase);
    wait_cycles(NOTE_CYCLES);
    check(room.cam_valid == '0, {"CAM entries left after ", phase});
    check(obs.ovf_valid == '0, {"overflow entries left after ", phase});
  endtask

  // Words for one prefix in consecutive cycles, each decided on the table that the word before
  // it left. With the CAM full an XOFF without an entry takes an overflow entry and is
  // reported as refused, an XOFF with one restarts its age, and an XON frees it. With a free
  // CAM entry the first XOFF allocates it and the next word finds it.
  task automatic test_ovf_back_to_back();
    prefix_t p;
    cw_type_e kinds[$];
    prefix_t list[$];
    int refused_before;
    int k;
    $display("cycle %0d: XOFF and XON of one prefix back to back", cycle);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);

    // XOFF, XON, XOFF
    refused_before = refused_events;
    kinds = {CW_XOFF, CW_XON, CW_XOFF};
    list = {p, p, p};
    cw_burst(kinds, list);
    wait_cycles(10);
    check(ovf_holding(p) == 1, $sformatf(
          "XOFF, XON, XOFF: %0d overflow entries hold the prefix, expected 1", ovf_holding(p)));
    check(refused_events - refused_before == 2, $sformatf(
          "XOFF, XON, XOFF: %0d refusals, expected 2", refused_events - refused_before));

    // XON, XOFF, XOFF, XON with the prefix already in the table
    refused_before = refused_events;
    kinds = {CW_XON, CW_XOFF, CW_XOFF, CW_XON};
    list = {p, p, p, p};
    cw_burst(kinds, list);
    wait_cycles(10);
    check(ovf_holding(p) == 0, "XON, XOFF, XOFF, XON: prefix still in the overflow table");
    check(refused_events - refused_before == 1, $sformatf(
          "XON, XOFF, XOFF, XON: %0d refusals, expected 1", refused_events - refused_before));

    // XOFF, XOFF
    refused_before = refused_events;
    kinds = {CW_XOFF, CW_XOFF};
    list = {p, p};
    cw_burst(kinds, list);
    wait_cycles(10);
    check(ovf_holding(p) == 1, $sformatf(
          "XOFF, XOFF: %0d overflow entries hold the prefix, expected 1", ovf_holding(p)));
    check(refused_events - refused_before == 1, $sformatf(
          "XOFF, XOFF: %0d refusals, expected 1", refused_events - refused_before));
    check(room.cam_valid == '1 && entry_of(p) < 0, "CAM changed by overflow words");
    clear_tables("back to back, CAM full");

    // A free CAM entry: XOFF, XOFF, then XOFF, XON
    p = make_prefix(flow_route[FLOW_G], 2);
    refused_before = refused_events;
    kinds = {CW_XOFF, CW_XOFF};
    list = {p, p};
    cw_burst(kinds, list);
    wait_cycles(10);
    k = entry_of(p);
    check(k >= 0 && room.cam_valid == NSAQ'(1) << k, "XOFF, XOFF: not exactly one entry");
    check(k >= 0 && obs.out_xoff[k], "XOFF, XOFF: entry not in Xoff");
    check(ovf_holding(p) == 0 && refused_events == refused_before,
          "XOFF, XOFF with a free entry went to the overflow table");
    all_xon();
    drain("back to back, XOFF XOFF");
    wait_cycles(NOTE_CYCLES);
    check(room.cam_valid == '0, "entry left after XOFF, XOFF and its XON");
    kinds = {CW_XOFF, CW_XON};
    list  = {p, p};
    cw_burst(kinds, list);
    @(posedge clk);
    @(negedge clk);
    k = entry_of(p);
    check(k >= 0 && room.cam_valid == NSAQ'(1) << k, "XOFF, XON: not exactly one entry");
    check(k >= 0 && !obs.out_xoff[k], "XOFF, XON: entry left in Xoff");
    check(ovf_holding(p) == 0 && refused_events == refused_before,
          "XOFF, XON with a free entry went to the overflow table");
    wait_cycles(30);
    check(entry_of(p) < 0, "XOFF, XON: empty entry in Xon not released");
    clear_tables("back to back, free entry");
  endtask

  // An XOFF for a prefix held in the overflow table while one copy of its entry is flipped, in
  // the cycle in which the word is on the ports or in the next one. One copy still holds the
  // prefix, so the XOFF finds the entry, takes no other and is not refused. The copy is repaired
  // and reported once.
  task automatic test_ovf_flip_xoff();
    prefix_t p;
    int slot;
    int refused_before;
    int parity_before;
    int lost_before;
    $display("cycle %0d: XOFF in the cycle of a flip of its overflow entry", cycle);
    expect_ras = 1'b1;
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);
    xoff(p);
    wait_cycles(10);
    slot = ovf_slot_of(p);
    check(slot >= 0, "precondition: prefix in the overflow table");
    if (slot < 0) slot = 0;
    for (int offset = 0; offset < 2; offset++) begin
      for (int copy = 0; copy < 2; copy++) begin
        refused_before = refused_events;
        parity_before  = err_count[ERR_CAM_PARITY];
        lost_before    = err_count[ERR_CAM_LOST];
        @(posedge clk);
        ctl.cw_valid <= 1'b1;
        ctl.cw_type <= CW_XOFF;
        ctl.cw_body <= '0;
        ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= p.len;
        ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= p.prefix;
        if (offset == 1) begin
          @(posedge clk);
          ctl.cw_valid <= 1'b0;
        end
        @(negedge clk);
        flip_ovf_copy(copy, slot, $urandom_range(34));
        if (offset == 0) begin
          @(posedge clk);
          ctl.cw_valid <= 1'b0;
        end
        foreach (xoffs[i]) if (xoffs[i].prefix == p) xoffs[i].refreshed = cycle;
        wait_cycles(10);
        check(
            ovf_holding(p) == 1 && ovf_slot_of(p) == slot, $sformatf(
            "flip of copy %0d, offset %0d: prefix not kept in its own overflow entry", copy, offset
            ));
        check(refused_events == refused_before, $sformatf(
              "flip of copy %0d, offset %0d: XOFF refused", copy, offset));
        check(
            err_count[ERR_CAM_PARITY] - parity_before == 1 &&
                  err_last_addr[ERR_CAM_PARITY] == 8 + slot,
            $sformatf(
            "flip of copy %0d, offset %0d: %0d parity events",
            copy,
            offset,
            err_count[ERR_CAM_PARITY] - parity_before
            ));
        check(err_count[ERR_CAM_LOST] == lost_before, "entry with one flipped copy reported lost");
        check(dut.u_saq.u_iso.ovf_copy_q[0][slot] == dut.u_saq.u_iso.ovf_copy_q[1][slot],
              "flipped overflow copy not repaired");
      end
    end
    clear_tables("XOFF against a flip");
    expect_ras = 1'b0;
  endtask

  // One copy of an overflow entry is flipped, and in the cycle in which the other copy is
  // written back over it, that source copy takes one flip or two. The entry must end lost and
  // reported, and never with one wrong prefix in both copies.
  task automatic test_ovf_repair_source(input int flips);
    prefix_t p;
    int slot;
    int parity_before;
    int lost_before;
    int first_bit;
    int second_bit;
    $display("cycle %0d: overflow repair with %0d flips of its source copy", cycle, flips);
    expect_ras = 1'b1;
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);
    xoff(p);
    wait_cycles(10);
    slot = ovf_slot_of(p);
    check(slot >= 0, "precondition: prefix in the overflow table");
    if (slot < 0) slot = 0;
    parity_before = err_count[ERR_CAM_PARITY];
    lost_before   = err_count[ERR_CAM_LOST];
    @(negedge clk);
    flip_ovf_copy(0, slot, $urandom_range(34));
    @(negedge clk);
    first_bit = $urandom_range(34);
    second_bit = (first_bit + $urandom_range(34, 1)) % 35;
    flip_ovf_copy(1, slot, first_bit);
    if (flips == 2) flip_ovf_copy(1, slot, second_bit);
    foreach (xoffs[i]) if (xoffs[i].prefix == p) xoffs[i].active = 1'b0;
    wait_cycles(10);
    check(!obs.ovf_valid[slot], "overflow entry kept after its repair source failed");
    check(err_count[ERR_CAM_LOST] - lost_before == 1 && err_last_addr[ERR_CAM_LOST] == 8 + slot,
          $sformatf(
          "%0d lost events after the repair source failed", err_count[ERR_CAM_LOST] - lost_before));
    check(err_count[ERR_CAM_PARITY] - parity_before == 1, $sformatf(
          "%0d parity events for one repaired copy", err_count[ERR_CAM_PARITY] - parity_before));
    check(
        !(dut.u_saq.u_iso.ovf_copy_q[0][slot] == dut.u_saq.u_iso.ovf_copy_q[1][slot]
            && dut.u_saq.u_iso.ovf_copy_q[0][slot].prefix != p),
        "one wrong prefix written into both copies");
    clear_tables("overflow repair source");
    expect_ras = 1'b0;
  endtask

  // OVERFLOW ENTRY TO CAM ENTRY
  // The output decides a control word in the cycle after it is on the control port.
  localparam int CW_DECIDE_CYCLES = 1;
  localparam int AGE_REFRESH = 128;  // refresh period of the ageing checks

  bit watch_on = 1'b0;
  prefix_t watch_prefix;  // prefix of the XOFF that is timed
  int watch_index = 0;  // CAM entry whose free is timed
  int watch_free_cycle = -1;  // first cycle with the entry free
  int watch_word_cycle = -1;  // cycle with the XOFF on the control port
  int watch_both = 0;  // cycles with the prefix in the CAM and the overflow table at once

  always @(posedge clk) begin
    if (watch_on) begin
      if (watch_free_cycle < 0 && !room.cam_valid[watch_index]) watch_free_cycle = cycle;
      if (ctl.cw_valid && ctl.cw_type == CW_XOFF
          && ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] == watch_prefix.len
          && ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] == watch_prefix.prefix) begin
        watch_word_cycle = cycle;
      end
      if (ovf_holding(watch_prefix) > 0 && entry_of(watch_prefix) >= 0) watch_both++;
    end
  end

  // With the CAM full, an XOFF goes to the overflow table. Once a CAM entry is free, the next
  // XOFF for that prefix takes the entry in Xoff and frees the overflow entry at once. The new
  // entry ages from that XOFF, so it is still in Xoff two refresh periods later, while the age
  // of the overflow entry would have cleared it by then.
  task automatic test_ovf_move();
    prefix_t p;
    prefix_t freed;
    int refused_before;
    int sent;
    int k;
    $display("cycle %0d: XOFF of an overflow entry with a free CAM entry", cycle);
    cfg.refresh_cycles <= 16'(AGE_REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);
    freed = make_prefix(flow_route[0], 3);
    refused_before = refused_events;
    xoff(p);
    sent = cycle;
    wait_cycles(10);
    check(ovf_holding(p) == 1 && entry_of(p) < 0, "precondition: prefix in the overflow table");
    check(refused_events - refused_before == 1, "XOFF into the overflow table not refused");
    xon(freed);
    wait_cycles(20);
    check(entry_of(freed) < 0 && room.cam_valid != '1, "precondition: one CAM entry free");

    refused_before = refused_events;
    watch_prefix = p;
    watch_both = 0;
    watch_on = 1'b1;
    wait_cycles(sent + AGE_REFRESH * 3 / 2 - cycle);
    xoff(p);
    sent = cycle;
    wait_cycles(10);
    k = entry_of(p);
    check(k >= 0, "XOFF of an overflow entry took no free CAM entry");
    check(k >= 0 && obs.out_xoff[k], "entry taken from the overflow table not in Xoff");
    check(ovf_holding(p) == 0, "overflow entry kept after its prefix took a CAM entry");
    check(refused_events == refused_before, "XOFF that took a CAM entry reported as refused");
    check(watch_both == 0, "prefix held by the CAM and the overflow table in one cycle");
    watch_on = 1'b0;

    wait_cycles(sent + 2 * AGE_REFRESH - 10 - cycle);
    k = entry_of(p);
    check(k >= 0 && obs.out_xoff[k], "entry from the overflow table aged from the overflow entry");
    wait_cycles(sent + 3 * AGE_REFRESH + 10 - cycle);
    k = entry_of(p);
    check(k < 0 || !obs.out_xoff[k], "entry from the overflow table in Xoff past its age");
    foreach (xoffs[i]) xoffs[i].active = 1'b0;
    clear_tables("overflow entry to CAM entry");
  endtask

  // With the CAM full, an XOFF that finds its prefix in the overflow table restarts the age of
  // that entry and changes nothing else.
  task automatic test_ovf_restart_full();
    prefix_t p;
    int refused_before;
    int slot;
    int sent;
    logic [NSAQ-1:0] cam_before;
    $display("cycle %0d: XOFF of an overflow entry with the CAM full", cycle);
    cfg.refresh_cycles <= 16'(AGE_REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);
    xoff(p);
    sent = cycle;
    wait_cycles(10);
    slot = ovf_slot_of(p);
    check(slot >= 0, "precondition: prefix in the overflow table");

    wait_cycles(sent + AGE_REFRESH * 3 / 2 - 12 - cycle);
    for (int f = 0; f < NSAQ; f++) xoff(make_prefix(flow_route[f], 3));
    cam_before = room.cam_valid;
    refused_before = refused_events;
    xoff(p);
    sent = cycle;
    wait_cycles(10);
    check(ovf_holding(p) == 1 && ovf_slot_of(p) == slot,
          "XOFF with the CAM full moved its overflow entry");
    check(room.cam_valid == cam_before && cam_before == '1 && entry_of(p) < 0,
          "XOFF with the CAM full changed the CAM");
    check(refused_events == refused_before, "XOFF of an overflow entry reported as refused");

    wait_cycles(sent + 2 * AGE_REFRESH - 10 - cycle);
    check(ovf_holding(p) == 1, "overflow entry aged out without its age restarted");
    wait_cycles(sent + 3 * AGE_REFRESH + 10 - cycle);
    check(ovf_holding(p) == 0, "overflow entry kept past its age");
    foreach (xoffs[i]) xoffs[i].active = 1'b0;
    clear_tables("overflow entry with the CAM full");
  endtask

  // An XON frees a CAM entry through its release while an XOFF for a prefix in the overflow
  // table follows it a few cycles later. The XOFF takes the entry only if the entry was free at
  // the start of the cycle that decides the XOFF. An entry freed at the end of that cycle is not
  // yet free, and the XOFF restarts the age of its overflow entry instead.
  task automatic test_ovf_move_release();
    prefix_t p;
    prefix_t victim;
    int moved = 0;
    int kept = 0;
    int kept_at_free = 0;
    int refused_before;
    int k;
    $display("cycle %0d: XOFF of an overflow entry against the release of a CAM entry", cycle);
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    fill_cam(3);
    p = make_prefix(flow_route[FLOW_H], 3);
    victim = make_prefix(flow_route[0], 3);
    for (int gap = 1; gap <= 6; gap++) begin
      bit expect_move;
      if (entry_of(p) >= 0) begin
        xon(p);
        wait_cycles(20);
      end
      if (entry_of(victim) < 0) begin
        xoff(victim);
        wait_cycles(10);
      end
      if (ovf_holding(p) == 0) begin
        xoff(p);
        wait_cycles(10);
      end
      check(room.cam_valid == '1 && ovf_holding(p) == 1, $sformatf(
            "gap %0d: precondition, CAM full and prefix in the overflow table", gap));
      watch_index = entry_of(victim);
      if (watch_index < 0) watch_index = 0;
      watch_prefix = p;
      watch_free_cycle = -1;
      watch_word_cycle = -1;
      watch_both = 0;
      watch_on = 1'b1;
      refused_before = refused_events;

      // XON of the victim, then the XOFF gap cycles later
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type <= CW_XON;
      ctl.cw_body <= '0;
      ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= victim.len;
      ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= victim.prefix;
      foreach (xoffs[i]) if (xoffs[i].prefix == victim) xoffs[i].active = 1'b0;
      for (int n = 1; n < gap; n++) begin
        @(posedge clk);
        ctl.cw_valid <= 1'b0;
      end
      @(posedge clk);
      ctl.cw_valid <= 1'b1;
      ctl.cw_type <= CW_XOFF;
      ctl.cw_body <= '0;
      ctl.cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W] <= p.len;
      ctl.cw_body[BODY_PREFIX_LSB+:ROUTE_W] <= p.prefix;
      @(posedge clk);
      ctl.cw_valid <= 1'b0;
      foreach (xoffs[i]) if (xoffs[i].prefix == p) xoffs[i].refreshed = cycle;
      wait_cycles(20);
      watch_on = 1'b0;

      check(watch_free_cycle >= 0 && watch_word_cycle >= 0, $sformatf(
            "gap %0d: victim entry never freed or XOFF not seen", gap));
      expect_move = watch_free_cycle >= 0
          && watch_free_cycle <= watch_word_cycle + CW_DECIDE_CYCLES;
      k = entry_of(p);
      if (expect_move) begin
        moved++;
        check(k >= 0 && obs.out_xoff[k] && ovf_holding(p) == 0, $sformatf(
              "gap %0d: XOFF decided on a free entry did not take it", gap));
      end else begin
        kept++;
        if (watch_free_cycle == watch_word_cycle + CW_DECIDE_CYCLES + 1) kept_at_free++;
        check(k < 0 && ovf_holding(p) == 1 && room.cam_valid != '1, $sformatf(
              "gap %0d: XOFF decided before its entry was free took it", gap));
      end
      check(refused_events == refused_before, $sformatf("gap %0d: XOFF reported as refused", gap));
      check(watch_both == 0, $sformatf(
            "gap %0d: prefix held by the CAM and the overflow table in one cycle", gap));
    end
    $display("XOFF against a release: %0d took the entry, %0d kept the overflow entry", moved,
             kept);
    check(moved > 0 && kept > 0, "the XOFF never met the release on both sides");
    check(kept_at_free > 0, "no XOFF was decided in the cycle in which its entry was freed");
    clear_tables("overflow entry against a release");
  endtask

  // DIRECTED: FENCED DISCARDS
  // Packets queued when the port is fenced are discarded, and each is counted and reported as
  // a fenced drop that names its queue. Both flows are held by link Xoffs, so none has started.
  task automatic test_fence_drop();
    localparam int PACKETS = 6;
    prefix_t prefix_f;
    prefix_t prefix_g;
    int obs_before;
    int drops_before;
    int fenced_before;
    int seen;
    $display("cycle %0d: fenced discards", cycle);
    prefix_f = make_prefix(flow_route[FLOW_F], 1);
    prefix_g = make_prefix(flow_route[FLOW_G], 1);
    xoff(prefix_f);
    xoff(prefix_g);
    wait_cycles(10);
    check(entry_of(prefix_f) >= 0 && entry_of(prefix_g) >= 0,
          "no isolation queues for the fence test");
    for (int n = 0; n < PACKETS; n++) begin
      grant_now(n % 2 == 0 ? FLOW_G : FLOW_F, $urandom_range(32, 1), n);
      packets[last_grant].may_drop = 1'b1;
    end
    wait_cycles(100);
    obs_before = obs_drops;
    drops_before = drop_events;
    fenced_before = err_count[ERR_FENCED_DROP];
    expect_fence = 1'b1;
    cfg.port_fence[PORT] <= 1'b1;
    wait_cycles(100);
    seen = obs_drops - obs_before;
    check(seen == PACKETS, $sformatf("%0d of %0d packets dropped at the fence", seen, PACKETS));
    check(drop_events - drops_before == seen, $sformatf(
          "%0d counted drops for %0d drop reports", drop_events - drops_before, seen));
    check(err_count[ERR_FENCED_DROP] - fenced_before == seen, $sformatf(
          "%0d fenced drop events for %0d drop reports", err_count[ERR_FENCED_DROP] - fenced_before,
          seen));
    cfg.port_fence[PORT] <= 1'b0;
    expect_fence = 1'b0;
    fence_events_match("fenced discards");
    xon(prefix_f);
    xon(prefix_g);
    drain("fenced discards");
  endtask

  // DIRECTED: FENCE TIMING
  // The output queues act on the fence in the cycles in which the register holds it. A head
  // picked for a fenced discard is dropped in the next cycle and, at an idle output, reported
  // in the third cycle after its pick, so one picked in the last fenced cycle is reported two
  // cycles after the clear. Cycles are counted as the monitors below see them.
  localparam int FENCE_PICK_REPORT = 3;  // pick to drop report at an idle output
  localparam int FENCE_CLEAR_REPORT = 2;  // clear to the report of a pick just before it

  int fence_set_cycle = -1;  // first cycle of the last fence
  int fence_clear_cycle = -1;  // first cycle after it
  int grant_cycle = -1;
  int counted_cycle = -1;
  int fence_event_cycle = -1;
  bit fence_was = 1'b0;

  always @(posedge clk) begin
    if (cfg.port_fence[PORT] && !fence_was) fence_set_cycle = cycle;
    if (!cfg.port_fence[PORT] && fence_was) fence_clear_cycle = cycle;
    fence_was = cfg.port_fence[PORT];
    if (room.grant_valid) grant_cycle = cycle;
    if (stat.out_drop) counted_cycle = cycle;
    if (drop_err.ev.valid && drop_err.ev.code == ERR_FENCED_DROP) fence_event_cycle = cycle;
  end

  task automatic fence_pulse(input int hold);
    @(posedge clk);
    cfg.port_fence[PORT] <= 1'b1;
    repeat (hold) @(posedge clk);
    cfg.port_fence[PORT] <= 1'b0;
  endtask

  function automatic void fence_report_check(input int seq, input string trial);
    check(counted_cycle == report_cycle[seq] && fence_event_cycle == report_cycle[seq], $sformatf(
          "%s: drop counted in cycle %0d, FENCED_DROP in %0d, report in %0d",
          trial,
          counted_cycle,
          fence_event_cycle,
          report_cycle[seq]
          ));
  endfunction

  task automatic test_fence_clear();
    localparam int SWEEP_FIRST = 8;
    localparam int SWEEP_LAST = 32;
    int kept_last = -1;
    int dropped_first = -1;
    int report_after_grant = -1;
    int lead_sent = 0;
    int lead_dropped = 0;
    $display("cycle %0d: fence timing", cycle);
    gap_rate = 0;
    beat_wait_lo = 0;
    beat_wait_hi = 0;
    credit_rate = 100;
    ready_rate = 100;
    expect_fence = 1'b1;

    // Fences of one to three cycles on a written head held by the credit room. The head is
    // picked in the first fenced cycle whatever the length.
    credit_cap = 0;
    for (int hold = 1; hold <= 3; hold++) begin
      int seq;
      string trial;
      trial = $sformatf("fence of %0d cycles on a held head", hold);
      grant_now(FLOW_H, 32, 1);
      seq = last_grant;
      packets[seq].may_drop = 1'b1;
      wait_cycles(40);
      fence_pulse(hold);
      wait_cycles(20);
      check(reported.exists(seq), {trial, ": not dropped"});
      if (reported.exists(seq)) begin
        check(report_cycle[seq] == fence_set_cycle + FENCE_PICK_REPORT, $sformatf(
              "%s: fenced from cycle %0d, reported in cycle %0d",
              trial,
              fence_set_cycle,
              report_cycle[seq]
              ));
        fence_report_check(seq, trial);
      end
    end
    credit_cap = (1 << CRED_W) - 1;
    wait_cycles(60);

    // A written head is let go by the credit room a few cycles before a long fence, so that one
    // trial picks it to be sent in the cycle before the fence. That one must be dropped, since
    // no packet leaves its queue to be sent while the fence holds (a_fenced_no_send).
    for (int lead = 0; lead <= 4; lead++) begin
      int seq;
      credit_cap = 0;
      grant_now(FLOW_H, 32, 3);
      seq = last_grant;
      packets[seq].may_drop = 1'b1;
      wait_cycles(40);
      @(posedge clk);
      credit_cap = (1 << CRED_W) - 1;
      repeat (lead) @(posedge clk);
      fence_pulse(10);
      wait_cycles(60);
      if (reported.exists(seq)) begin
        lead_dropped++;
        fence_report_check(seq, $sformatf("fence %0d cycles after the room", lead));
      end else begin
        lead_sent++;
        check(!packets.exists(seq), $sformatf(
              "fence %0d cycles after the room: packet neither dropped nor delivered", lead));
      end
    end
    check(lead_dropped > 0 && lead_sent > 0, $sformatf(
          "room ahead of the fence: %0d packets sent, %0d dropped", lead_sent, lead_dropped));

    // A packet granted just before the fence, whose fence is cleared a cycle later in each trial,
    // so that the clear passes the cycle in which its written head is picked. The trials up to
    // that cycle send the packet, and the rest drop it with a report in the same cycle.
    for (int hold = SWEEP_FIRST; hold <= SWEEP_LAST; hold++) begin
      int seq;
      string trial;
      trial = $sformatf("fence of %0d cycles after the grant", hold);
      grant_now(FLOW_H, 32, 2);
      seq = last_grant;
      packets[seq].may_drop = 1'b1;
      fence_pulse(hold);
      wait_cycles(60);
      if (reported.exists(seq)) begin
        if (dropped_first < 0) begin
          dropped_first = hold;
          report_after_grant = report_cycle[seq] - grant_cycle;
          check(report_cycle[seq] == fence_clear_cycle + FENCE_CLEAR_REPORT, $sformatf(
                "%s, the first to drop: cleared in cycle %0d, reported in cycle %0d",
                trial,
                fence_clear_cycle,
                report_cycle[seq]
                ));
        end
        check(report_cycle[seq] - grant_cycle == report_after_grant, $sformatf(
              "%s: reported %0d cycles after the grant, the first drop %0d",
              trial,
              report_cycle[seq] - grant_cycle,
              report_after_grant
              ));
        fence_report_check(seq, trial);
      end else begin
        kept_last = hold;
        check(!packets.exists(seq), {trial, ": packet neither dropped nor delivered"});
      end
    end
    $display("fence timing: sent up to a fence of %0d cycles, dropped from %0d", kept_last,
             dropped_first);
    check(kept_last >= SWEEP_FIRST && dropped_first == kept_last + 1,
          "fence timing: no single fence length parts the sent packets from the dropped ones");

    expect_fence = 1'b0;
    fence_events_match("fence timing");
    credit_rate = 30;
    ready_rate = 80;
    gap_rate = 20;
    beat_wait_lo = 3;
    beat_wait_hi = 6;
    drain("fence timing");
  endtask

  // RANDOM: TWO DROPS IN ONE CYCLE
  // A head-of-queue timeout of 3 cycles, short and long packets at a high rate, a partner that
  // frees one cell every 4 to 10 cycles of a buffer of 8 to 24 cells, and link Xoffs every few
  // cycles. A head discarded in the buffer now and then meets the end of a timed-out packet
  // whose rows are thrown away, and each must be counted and reported as a timeout.
  int drop_pairs = 0;

  always @(posedge clk) begin
    if (rst_n && dut.discard_start && dut.sink_end) drop_pairs++;
  end

  task automatic test_drop_pair();
    int obs_before;
    int drops_before;
    int hol_before;
    int pairs_before;
    $display("cycle %0d: two drops in one cycle", cycle);
    expect_ras = 1'b1;
    all_may_drop = 1'b1;
    bad_rate = 0;
    cancel_rate = 0;
    grant_rate = 80;
    ready_rate = 100;
    cfg.hol_timeout <= 16'd3;
    wait_cycles(5);
    obs_before = obs_drops;
    drops_before = drop_events;
    hol_before = err_count[ERR_HOL_TIMEOUT];
    pairs_before = drop_pairs;
    granting = 1'b1;
    for (int round = 0; round < 1500; round++) begin
      int f;
      max_len = ($urandom_range(1) == 0) ? 1 : 32;
      credit_cap = $urandom_range(24, 8);
      credit_rate = $urandom_range(25, 10);
      ready_rate = $urandom_range(100, 20);
      f = $urandom_range(NFLOW - 1);
      if ($urandom_range(99) < 50) xoff(make_prefix(flow_route[f], 1));
      else all_xon();
      wait_cycles($urandom_range(40, 5));
    end
    all_xon();
    drain("two drops in one cycle");
    $display("two drops in one cycle: %0d drops, %0d cycles with a discard and a sink end",
             obs_drops - obs_before, drop_pairs - pairs_before);
    check(drop_pairs > pairs_before, "no discard met the end of a sunk packet");
    check(drop_events - drops_before == obs_drops - obs_before, $sformatf(
          "%0d counted drops for %0d drop reports", drop_events - drops_before,
          obs_drops - obs_before));
    check(err_count[ERR_HOL_TIMEOUT] - hol_before == obs_drops - obs_before, $sformatf(
          "%0d timeout events for %0d drop reports", err_count[ERR_HOL_TIMEOUT] - hol_before,
          obs_drops - obs_before));
    cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
    credit_cap = (1 << CRED_W) - 1;
    credit_rate = 30;
    ready_rate = 80;
    all_may_drop = 1'b0;
    max_len = 32;
    wait_cycles(5);
    expect_ras = 1'b0;
  endtask

  // DISCARD FROM A FULL BUFFER
  // Every allowance is full, so the packets hold every cell of the buffer, and the head of the
  // normal queue times out. An eight-cell grant into the normal queue follows the start of the
  // discard at each offset, or in the first cycle that its allowance allows, with its header
  // beat two cycles after the grant, as through the crossbar of the switch. Its commit must fit
  // the buffer's free count (a_enqueue_room), the head's cells must come back one a cycle on the
  // schedule of the specification, and every other packet must arrive intact.
  localparam int FULL_LEN = MAX_PLEN;
  localparam int FULL_CELLS = (MAX_PLEN + CELL_WORDS - 1) / CELL_WORDS;
  localparam int TIMEOUT_MARGIN = 20;
  localparam int LAST_OFFSET = 10;

  int discard_cycle = -1;  // last discard start in the buffer
  bit returns_on = 1'b0;
  int returns[$];  // cycles from the discard start to each cell freed in the normal queue

  always @(posedge clk) begin
    if (rst_n && dut.discard_start) discard_cycle = cycle;
    if (rst_n && returns_on && room.free_valid && room.free_q == '0) begin
      for (int n = 0; n < int'(room.free_cells); n++) returns.push_back(cycle - discard_cycle);
    end
  end

  // A discard whose trailer is in the buffer gives cell 0 back 5 cycles after it starts and
  // cell k, k >= 1, k + 6 cycles after it, one cell a cycle.
  function automatic bit returns_match(input int cells);
    if (returns.size() != cells) return 1'b0;
    foreach (returns[k]) if (returns[k] != ((k == 0) ? 5 : k + 6)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string returns_text();
    string text = "";
    foreach (returns[k]) text = {text, $sformatf(" +%0d", returns[k])};
    return text;
  endfunction

  // The normal queue is filled first, so that its head times out well before any SAQ head.
  task automatic fill_allowances(output int head);
    oq_t q;
    for (int n = 0; n < OUT_NQ_ALLOW_CELLS / FULL_CELLS; n++) begin
      grant_now(FLOW_H + n % 4, FULL_LEN, n % NPORT);
      if (n == 0) head = last_grant;
      check(packets[last_grant].queue == 0, "filling packet not in the normal queue");
    end
    for (int k = 0; k < NSAQ; k++) begin
      q = oq_t'(entry_of(make_prefix(flow_route[k], 3)) + 1);
      for (int n = 0; n < OUT_SAQ_ALLOW_CELLS / FULL_CELLS; n++) begin
        grant_now(k, FULL_LEN, (k + n) % NPORT);
        check(packets[last_grant].queue == q, $sformatf(
              "filling packet of flow %0d in queue %0d", k, packets[last_grant].queue));
      end
    end
    while (xbar_order.size() > 0 || pending_grants > 0) @(posedge clk);
    wait_cycles(10);
  endtask

  task automatic test_discard_full();
    int first = 0;
    int last = LAST_OFFSET;
    int only_offset;
    $display("cycle %0d: grants against a discard from a full buffer", cycle);
    if ($value$plusargs("offset=%d", only_offset)) begin
      first = only_offset;
      last  = only_offset;
    end
    expect_ras = 1'b1;
    for (int offset = first; offset <= last; offset++) begin
      int head;
      int start;
      int granted;
      int seq;
      string phase;
      phase = $sformatf("discard from a full buffer, offset %0d", offset);

      // Full allowances, nothing sent
      cfg.refresh_cycles <= 16'(20 * REFRESH);
      credit_cap = 0;
      fill_cam(3);
      fill_allowances(head);
      packets[head].may_drop = 1'b1;
      for (int q = 0; q < NOQ; q++) begin
        check(owed[q] == allowance(oq_t'(q)), $sformatf(
              "%s: queue %0d holds %0d cells before the discard", phase, q, owed[q]));
      end
      check(owed_total() == OUT_CELLS, $sformatf("%s: %0d cells granted", phase, owed_total()));

      // The head times out a few cycles from now, and no other head comes near its timeout
      start = cycle;
      returns.delete();
      returns_on = 1'b1;
      cfg.hol_timeout <= 16'(cycle - beat_cycle[head] + TIMEOUT_MARGIN);
      while (discard_cycle < start && cycle - start < 4 * TIMEOUT_MARGIN) @(posedge clk);
      check(discard_cycle >= start, $sformatf("%s: the head was not discarded", phase));

      // Grant into the returned allowance
      do
        @(negedge clk);
      while (cycle < discard_cycle + offset || owed[0] + FULL_CELLS > allowance(0) ||
             !ready_prev || cam_change_prev || cam_change_prev2);
      granted = cycle - discard_cycle;
      beat_wait_lo = 1;
      beat_wait_hi = 1;
      grant_here(FLOW_H + 1, FULL_LEN, 3);
      seq = last_grant;
      check(seq >= 0 && packets[seq].queue == 0, $sformatf(
            "%s: grant not made into the normal queue", phase));
      while (seq >= 0 && !beat_cycle.exists(seq)) @(posedge clk);
      beat_wait_lo = 3;
      beat_wait_hi = 6;
      $display("%s: grant %0d cycles and header beat %0d cycles after the discard start", phase,
               granted, beat_cycle[seq] - discard_cycle);
      wait_cycles(30);
      returns_on = 1'b0;
      check(reported.exists(head), $sformatf("%s: no drop report of the head", phase));
      check(returns_match(FULL_CELLS), $sformatf("%s: cells of the head back at%s", phase,
                                                  returns_text()));
      if (offset == first) $display("%s: cells of the head back at%s", phase, returns_text());

      cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
      credit_cap = (1 << CRED_W) - 1;
      clear_tables(phase);
    end
    expect_ras = 1'b0;
  endtask

  // SINK BEHIND A SLOW ARRIVAL
  // Packet B follows A in the normal queue, its rows arrive slowly, and its read starts while A
  // is still being sent. B then times out in its start slot and is read and thrown away as its
  // rows arrive, so its last row, of one word, reaches an empty read buffer. The sink's free
  // must come no earlier than the cycle in which the buffer counts B's last cell free.
  localparam int SINK_LEN = MAX_PLEN - 1;
  localparam int SINK_CELLS = (SINK_LEN + CELL_WORDS - 1) / CELL_WORDS;
  localparam int SINK_ROUNDS = 4;

  bit sink_watch = 1'b0;
  int sink_releases = 0;  // cells counted free by the buffer since A's read started
  int sink_last_release = -1;  // cycle in which B's last cell is counted free
  int sink_last_issue = -1;  // cycle in which the reader issues a last row
  int sink_end_cycle = -1;
  int sink_row_gap = -1;  // last row issue to its sink
  int sink_free_cycle = -1;
  int send_starts = 0;

  always @(posedge clk) begin
    if (rst_n && sink_watch) begin
      if (dut.rd_start && !dut.rd_discard) send_starts++;
      if (dut.u_store.u_cbuf.release_valid && send_starts > 0) begin
        sink_releases++;
        if (sink_releases == MAX_PKT_CELLS + SINK_CELLS) sink_last_release = cycle;
      end
      if (dut.u_store.u_cbuf.u_read.issue && dut.u_store.u_cbuf.u_read.last_row) begin
        sink_last_issue = cycle;
      end
      if (dut.sink_end) begin
        sink_end_cycle = cycle;
        sink_row_gap   = cycle - sink_last_issue;
      end
      if (room.free_valid && sink_end_cycle >= 0 && sink_free_cycle < 0) sink_free_cycle = cycle;
    end
  end

  task automatic test_sink_slow();
    int tight = 0;
    $display("cycle %0d: sink of a packet behind its own slow arrival", cycle);
    expect_ras = 1'b1;
    for (int round = 0; round < SINK_ROUNDS; round++) begin
      int a;
      int b;
      int waited;
      string phase;
      phase = $sformatf("sink behind a slow arrival, round %0d", round);
      sink_releases = 0;
      sink_last_release = -1;
      sink_last_issue = -1;
      sink_end_cycle = -1;
      sink_row_gap = -1;
      sink_free_cycle = -1;
      send_starts = 0;
      ready_rate = 100;
      gap_rate = 0;
      sink_watch = 1'b1;

      // A arrives at once and B slowly behind it
      grant_now(FLOW_H, MAX_PLEN, 1);
      a = last_grant;
      grant_now(FLOW_H, SINK_LEN, 2);
      b = last_grant;
      packets[b].may_drop = 1'b1;
      while (!beat_cycle.exists(b)) @(posedge clk);
      gap_rate = 85 + 3 * round;

      // B's read starts, the link stops, and B times out in its slot
      waited = 0;
      while (send_starts < 2 && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      check(send_starts == 2, $sformatf("%s: the read of B did not start", phase));
      ltx_on = 1'b0;
      cfg.hol_timeout <= 16'd4;
      wait_cycles(12);
      cfg.hol_timeout <= 16'(DEF_HOL_TIMEOUT);
      ltx_on = 1'b1;

      waited = 0;
      while ((sink_free_cycle < 0 || pending_grants > 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(20);
      sink_watch = 1'b0;
      check(reported.exists(b) && !reported.exists(a), $sformatf(
            "%s: drop reports of A %0d and B %0d", phase, reported.exists(a), reported.exists(b)));
      check(sink_end_cycle >= 0 && sink_free_cycle >= 0 && sink_last_release >= 0, $sformatf(
            "%s: B was not sunk (sink %0d, free %0d)", phase, sink_end_cycle, sink_free_cycle));
      check(sink_free_cycle >= sink_last_release, $sformatf(
            "%s: B's cells back in cycle %0d, its last cell counted free in cycle %0d", phase,
            sink_free_cycle, sink_last_release));
      $display("%s: last row sunk %0d cycles after its issue, free %0d cycles after it", phase,
               sink_row_gap, sink_free_cycle - sink_end_cycle);
      if (sink_row_gap == 2) tight++;
      gap_rate = 20;
      ready_rate = 80;
      drain(phase);
    end
    check(tight > 0, "no sunk last row reached an empty read buffer");
    expect_ras = 1'b0;
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "outq_tb failed");
    $finish;
  endtask

  task automatic run_directed();
    test_cancel();
    test_cancel_marker();
    test_nested_marker();
    test_notify_repeat();
    test_reset_mid_packet();
    test_room();
    test_line_rate();
    test_back_to_back();
    test_hol_normal();
    test_hol_saq();
    test_hol_start_wins();
    test_cam_repair();
    test_cam_lost(1'b0);
    test_cam_lost(1'b1);
    test_ovf_parity();
    test_free_entry_unusable();
    test_flush();
    test_grant_release();
    test_offer_hold();
    test_pick_round_robin();
  endtask

  initial begin
    int drops_before;
    string only;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("outq_tb seed %0d", seed);
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(20);
    while (!room.ready) @(posedge clk);

    // One directed test alone, for debugging
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "cancel": test_cancel();
        "cancel_marker": test_cancel_marker();
        "nested_marker": test_nested_marker();
        "notify_repeat": test_notify_repeat();
        "reset_mid_packet": test_reset_mid_packet();
        "room": test_room();
        "pick_round_robin": test_pick_round_robin();
        "line_rate": test_line_rate();
        "back_to_back": test_back_to_back();
        "hol_normal": test_hol_normal();
        "hol_saq": test_hol_saq();
        "hol_start_wins": test_hol_start_wins();
        "cam_repair": test_cam_repair();
        "cam_lost": test_cam_lost(1'b0);
        "cam_lost_one_copy": test_cam_lost(1'b1);
        "ovf_parity": test_ovf_parity();
        "free_entry_unusable": test_free_entry_unusable();
        "flush": test_flush();
        "grant_release": test_grant_release();
        "offer_hold": test_offer_hold();
        "release_xoff": test_release_xoff();
        "notify_together": test_notify_together();
        "grant_meets_free": test_grant_meets_free();
        "ovf_back_to_back": test_ovf_back_to_back();
        "ovf_flip_xoff": test_ovf_flip_xoff();
        "ovf_move": test_ovf_move();
        "ovf_restart_full": test_ovf_restart_full();
        "ovf_move_release": test_ovf_move_release();
        "fence_drop": test_fence_drop();
        "fence_clear": test_fence_clear();
        "drop_pair": test_drop_pair();
        "discard_full": test_discard_full();
        "sink_slow": test_sink_slow();
        "ovf_repair_source": begin
          test_ovf_repair_source(1);
          test_ovf_repair_source(2);
        end
        default: check(1'b0, {"unknown test ", only});
      endcase
      finish();
    end

    // Idle latency: one short packet at an idle output, header word from its sop beat
    idle_probe = 1'b1;
    ready_rate = 100;
    bad_rate = 0;
    max_len = 1;
    granting = 1'b1;
    @(posedge clk);
    while (next_seq == 0) @(posedge clk);
    granting = 1'b0;
    drain("latency");
    idle_probe = 1'b0;
    $display("idle latency, sop beat to header word: %0d cycles", latency);
    check(latency >= 0 && latency <= MAX_LATENCY, $sformatf("idle latency %0d cycles", latency));

    // Random traffic with backpressure, room limits and bad packets
    ready_rate = 70;
    bad_rate = 10;
    max_len = 32;
    drops_before = drop_events;
    cancel_rate = 5;
    granting = 1'b1;
    wait_cycles(6000);
    drain("random");
    check(drop_events - drops_before == dropped, $sformatf(
          "drop count %0d, expected %0d", drop_events - drops_before, dropped));
    $display("random phase: %0d delivered, %0d dropped", delivered, dropped);

    // Link Xoff and Xon with isolation queues and markers
    for (int round = 0; round < 40; round++) begin
      int f;
      int turns;
      f = $urandom_range(NFLOW - 1);
      turns = $urandom_range(2, 1);
      granting = 1'b1;
      if ($urandom_range(99) < 60) xoff(make_prefix(flow_route[f], turns));
      else begin
        foreach (xoffs[i]) begin
          if (xoffs[i].active && $urandom_range(1)) begin
            xon(xoffs[i].prefix);
            break;
          end
        end
      end
      wait_cycles($urandom_range(120, 20));
      foreach (xoffs[i]) begin
        if (xoffs[i].active && cycle - xoffs[i].refreshed > REFRESH) xoff(xoffs[i].prefix);
      end
    end
    all_xon();
    drain("isolation");
    wait_cycles(50);
    check(room.cam_valid == '0, $sformatf("CAM entries left after Xon and drain: %b", room.cam_valid
          ));
    $display("isolation phase: %0d delivered, %0d dropped", delivered, dropped);

    // CAM full: more Xoff prefixes than entries go to the overflow table
    granting = 1'b1;
    expected_refused = refused_events;
    for (int f = 0; f < NFLOW; f++) xoff(make_prefix(flow_route[f], 3));
    wait_cycles(30);
    check(refused_events - expected_refused == NFLOW - NSAQ, $sformatf(
          "%0d refused allocations, expected %0d", refused_events - expected_refused, NFLOW - NSAQ
          ));
    wait_cycles(60);
    all_xon();
    drain("overflow");
    wait_cycles(50);
    check(room.cam_valid == '0, "CAM entries left after the overflow phase");

    // Isolation disabled: an unmatched Xoff goes to the overflow table
    granting = 1'b1;
    cfg.iso_en <= 1'b0;
    expected_refused = refused_events;
    xoff(make_prefix(flow_route[0], 1));
    wait_cycles(20);
    check(room.cam_valid == '0, "entry allocated while isolation is disabled");
    check(refused_events - expected_refused == 1, "Xoff with isolation disabled not refused");
    xon(make_prefix(flow_route[0], 1));
    cfg.iso_en <= 1'b1;
    drain("isolation disabled");

    // CAM and overflow table full: every queue is held until an overflow entry frees.
    // Ageing is slowed down so that no entry frees by itself meanwhile.
    granting  = 1'b1;
    only_flow = NFLOW - 1;
    cfg.refresh_cycles <= 16'(20 * REFRESH);
    for (int t = 4; t < 8; t++) xoff(make_prefix(route_t'(t), 1));
    for (int f = 0; f < NFLOW - 1; f++) xoff(make_prefix(flow_route[f], 3));
    xoff(make_prefix(route_t'(8'o14), 2));
    wait_cycles(100);
    begin
      int offers_before;
      offers_before = offers[NFLOW-1];
      check(dut.u_saq.u_iso.hold_all == 1'b0, "every queue held before the tables were full");
      xoff(make_prefix(route_t'(8'o15), 2));
      wait_cycles(10);
      offers_before = offers[NFLOW-1];
      wait_cycles(200);
      check(offers[NFLOW-1] == offers_before, $sformatf(
            "flow %0d offered while the CAM and overflow table were full", NFLOW - 1));
      xon(make_prefix(route_t'(8'o14), 2));
      wait_cycles(200);
      check(offers[NFLOW-1] > offers_before, "hold not released when an overflow entry freed");
    end
    all_xon();
    only_flow = -1;
    cfg.refresh_cycles <= 16'(REFRESH);
    drain("tables full");
    wait_cycles(50);
    check(room.cam_valid == '0, "CAM entries left after the full-table phase");

    // Ageing: an Xoff that is never refreshed clears by itself
    granting = 1'b1;
    xoff(make_prefix(flow_route[0], 1));
    wait_cycles(5 * REFRESH);
    foreach (xoffs[i]) xoffs[i].active = 1'b0;
    drain("ageing");
    wait_cycles(50);
    check(room.cam_valid == '0, "CAM entry left after ageing");

    cancel_rate = 0;
    run_directed();

    // Fence: queued packets are discarded and counted. No bad packet is granted before it, so
    // that no known-bad head, which raises no event, is discarded as the fence takes effect.
    bad_rate = 0;
    granting = 1'b1;
    wait_cycles(400);
    hold_grants = 1'b1;
    @(posedge clk);
    expect_fence = 1'b1;
    cfg.port_fence[PORT] <= 1'b1;
    foreach (packets[s]) packets[s].may_drop = 1'b1;
    wait_cycles(300);
    check(dut.head_valid == '0, "fenced output still holds packets");
    cfg.port_fence[PORT] <= 1'b0;
    expect_fence = 1'b0;
    fence_events_match("fence");
    hold_grants = 1'b0;
    drain("fence");

    // Port reset under traffic, and a grant in the first cycle after it
    for (int round = 0; round < 6; round++) begin
      granting = 1'b1;
      if (round % 2 == 1) xoff(make_prefix(flow_route[round], 1));
      wait_cycles($urandom_range(300, 50));
      port_reset($urandom_range(40, 1));
      granting = 1'b0;
      first_grant_after_reset($urandom_range(NFLOW - 1));
      granting = 1'b1;
      wait_cycles($urandom_range(300, 100));
      all_xon();
      drain("reset");
      wait_cycles(NOTE_CYCLES);
      check(xoff_left() == 0, "internal XOFF without XON after a reset");
    end

    // Full rate, no backpressure
    ready_rate = 100;
    credit_rate = 100;
    bad_rate = 0;
    gap_rate = 0;
    grant_rate = 100;
    granting = 1'b1;
    wait_cycles(500);
    begin
      int words_before;
      words_before = words_taken;
      wait_cycles(3000);
      $display("full rate: %0d words in 3000 cycles", words_taken - words_before);
    end
    drain("full rate");
    wait_cycles(NOTE_CYCLES);
    check(xoff_left() == 0, "internal XOFF without its XON");
    test_ovf_back_to_back();
    test_ovf_flip_xoff();
    test_ovf_repair_source(1);
    test_ovf_repair_source(2);
    test_ovf_move();
    test_ovf_restart_full();
    test_ovf_move_release();
    check(other_errors == 0, $sformatf("%0d unexpected error events", other_errors));

    $display("%0d packets delivered, %0d dropped, %0d drop events", delivered, dropped,
             drop_events);
    $display("%0d isolation queue grants, %0d marker wait cycles, %0d overflow fills", saq_grants,
             marker_waits, overflow_fills);
    $display("%0d cut-through starts, %0d internal notifications", cut_through, notify_events);
    $display("%0d cancelled grants, %0d port resets in mid-packet, ready at most %0d cycles after",
             cancelled, reset_mid_packet, ready_wait_max);
    check(
        saq_grants > 0 && marker_waits > 0 && overflow_fills > 0 && cut_through > 0
          && notify_events > 0 && cancelled > 0 && reset_mid_packet > 0,
        "a feature was never exercised");
    finish();
  end

endmodule
