// Unit testbench of the input queues, checked against a queue model.
module inq_tb;
  import pc_pkg::*;

  localparam int PORT = 3;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int FAIL_LIMIT = 100;
  localparam int DRAIN_CYCLES = 20000;
  localparam int BAD_RECORDS = 8;  // bad trailers the port remembers behind its heads
  // One grant every two cycles needs the next head in the cycle after a dequeue.
  localparam real RATE_TARGET = 0.5;

  typedef struct {
    header_t hdr;
    route_t route_in;
    port_t out;
    int flow_seq;
    iq_t queue;
    int cells;
    int sent_words;  // words the link delivered, fewer than hdr.len when aborted
    logic bad;
    logic [CRC32_W-1:0] crc;
    logic [WORD_W-1:0] words[MAX_PLEN];
    bit nulled;  // granted before a buffer flush
    int bad_known;  // first cycle in which the port holds its bad trailer, 0 if never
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
  pc_obs_if obs ();
  pc_err_if err ();
  pc_err_if drop_err ();

  pc_inq #(
      .PORT(PORT)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .pkt     (pkt),
      .req     (req),
      .beat    (beat),
      .bufstat (bufstat),
      .notify  (notify),
      .stat    (stat),
      .obs     (obs),
      .err     (err),
      .drop_err(drop_err)
  );

  always #5 clk = ~clk;

  // MODEL STATE
  packet_t queues[NIQ][$];
  packet_t transfers[$];  // granted, in grant order
  packet_t discard_wait[$];  // dropped at a head, cells not yet freed
  packet_t writing_packet;
  bit writing_active;
  int model_used = 0;
  int unreleased[NIQ];  // cells dequeued or dropped, not yet returned by the buffer
  int grants = 0;
  int dones = 0;
  bit done_next = 0;  // an eop beat moved in this cycle
  bit done_now = 0;  // one moved in the cycle before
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
  int coincide_timeout = 0;  // grants in the cycle their head timed out
  int saq_delivered = 0;
  int flushes = 0;
  int nulled_seen = 0;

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

  // ISOLATION KNOBS
  bit iso_traffic = 0;  // routes drawn from a few hot flows
  bit iso_checks = 0;  // avail_cells compared exactly with the model
  int notify_percent = 0;
  int ack_percent = 70;
  bit ack_next = 0;  // flow control raises xoff_ack in the next cycle
  bit req_last = 0;  // xoff_req was up and not acknowledged in the last cycle
  int reentries_requested = 0;  // back at IN_XOFF while the request names its XON
  bit order_fault_expected = 0;
  bit draining = 0;
  logic cfg_iso_en = 1'b0;  // applied at the start of the next cycle, like the register block
  cell_cnt_t cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
  cell_cnt_t cfg_xon_cells = cell_cnt_t'(DEF_XON_CELLS);
  logic [15:0] cfg_refresh_cycles = 16'(DEF_REFRESH_CYCLES);
  logic [15:0] cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);
  bit grant_prefer_high = 0;
  logic [NIQ-1:0] grant_mask = '1;
  bit quiet = 0;  // a deliberately broken rule runs, mismatches are counted only
  int quiet_mismatches = 0;
  bit notify_pending = 0;
  prefix_t notify_next_prefix;
  bit notify_next_xon;
  port_t notify_next_sender;
  int reorders = 0;
  int flow_count[longint];
  int flow_granted[longint];

  // ISOLATION MODEL
  bit m_valid[NSAQ];
  bit m_lost[NSAQ];
  bit m_lost_last[NSAQ];  // before the upsets of this cycle
  bit hold1[NSAQ];  // the header in lookup stage 1 matches the entry
  bit hold2[NSAQ];  // the header in lookup stage 2 matches the entry
  prefix_t m_prefix[NSAQ];
  bit m_blocked[NSAQ];
  int m_parent[NSAQ];
  int m_tag[NSAQ];
  bit m_xoff[NSAQ];
  bit m_link_xoff[NSAQ];
  bit m_xoff_owed[NSAQ];
  bit m_xon_owed[NSAQ];
  int m_gap[NSAQ];
  int m_enq[NIQ];
  int m_deq[NIQ];
  bit m_detect[NPORT];
  int m_refresh = 0;
  bit m_req;  // an allocation request in its second cycle
  bit m_req_notify;
  prefix_t m_req_prefix;
  bit m_req_lost[NSAQ];  // lost flags as the request's first cycle saw them
  int m_last_set = -1;  // entry written in the last cycle
  // What flow control may have promised, as the last two cycles showed it
  int window_last = 0;
  int window_before = 0;
  int promised_last = 0;
  prefix_t refusals[$];
  bit refused_now;  // a refusal in the last cycle, lost if a port reset follows at once
  bit last_word_xoff[longint];  // per prefix, the last word sent upstream was XOFF
  int xoff_taken_at[longint];  // per prefix, cycle of the last XOFF that flow control took
  bit xon_taken[longint];  // per prefix, an XON was taken since that XOFF

  // Start of cycle
  int s_qcells[NIQ];
  int s_qpkts[NIQ];
  int s_saq_cells[NSAQ];
  int s_avail;  // the registered figure the port shows
  int s_avail_now;  // from this cycle's counts
  int s_free_now;  // the same, not floored at zero
  int s_avail_next = 0;
  int max_saq_cells = 0;

  // Events of this cycle
  bit e_alloc;
  bit e_commit;
  iq_t e_commit_q;
  int e_commit_cells;
  bit e_bound;
  int e_bound_k;
  bit e_deq;
  iq_t e_deq_q;
  bit e_notify;
  bit e_notify_xon;
  prefix_t e_notify_prefix;
  port_t e_notify_sender;
  bit e_ack;
  bit e_ack_xon;
  int e_ack_k;

  // Counts for the report
  int allocations = 0;
  int releases = 0;
  int refused_allocs = 0;
  int xoff_words = 0;
  int xon_words = 0;
  int busy_refusals = 0;
  int seen_refusals = 0;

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
  logic [NPORT-1:0] fence_last = '0;  // the fences as the heads and the lookup see them
  logic [15:0] hol_timeout_last = 16'(DEF_HOL_TIMEOUT);  // the timeout as the head timers see it
  int force_header_len = 32;
  bit force_route_valid = 0;
  route_t force_route;
  bit force_bad = 0;
  logic [NPORT-1:0] want_other_rst = '0;
  bit rx_expect_busy;
  bit rx_stage_fits;
  bit rx_stage_reset;
  int stage_cells_now;  // cells of the header in lookup stage 2 this cycle
  bit side_fenced = 0;  // the buffer flush fences the input side
  int commits = 0;

  // A fault that fails every packet would otherwise run into the watchdog
  string current_phase = "start";

  task automatic fail(input string what);
    failed++;
    $display("[%0d] FAIL (%s) %s", cycle, current_phase, what);
    if (failed >= FAIL_LIMIT) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stopped after %0d failures", failed);
    end
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else if (quiet) quiet_mismatches++;
    else fail(what);
  endtask

  function automatic int cells_for(input int len);
    return (len + CELL_WORDS - 1) / CELL_WORDS;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Longest matching model entry that is not lost, or the detection queue of turn 0.
  function automatic iq_t match_queue(input route_t route, input bit lost[NSAQ]);
    int best;
    int best_len;
    best = -1;
    best_len = 0;
    for (int k = 0; k < NSAQ; k++) begin
      if (m_valid[k] && !lost[k] && prefix_match(
              route, m_prefix[k]
          ) && int'(m_prefix[k].len) > best_len) begin
        best = k;
        best_len = int'(m_prefix[k].len);
      end
    end
    if (best >= 0) return iq_t'(IQ_SAQ_BASE + best);
    return iq_t'(route[TURN_W-1:0]);
  endfunction

  function automatic iq_t expected_queue(input route_t route);
    return match_queue(route, m_lost);
  endfunction

  localparam port_t HOT_OUT[2] = '{3'd1, 3'd5};
  localparam port_t HOT_TURN1[3] = '{3'd2, 3'd4, 3'd6};

  function automatic route_t random_route();
    route_t route;
    route = route_t'({$urandom(), $urandom()});
    if (iso_traffic && ($urandom_range(0, 99) < 85)) begin
      route = '0;
      route[2:0] = HOT_OUT[$urandom_range(0, 1)];
      route[5:3] = HOT_TURN1[$urandom_range(0, 2)];
      route[6] = 1'($urandom_range(0, 1));
    end
    return route;
  endfunction

  function automatic prefix_t make_prefix(input int len, input route_t route);
    prefix_t p;
    p.len = turns_t'(len);
    p.prefix = route & prefix_mask(turns_t'(len));
    return p;
  endfunction

  function automatic packet_t new_packet(input int len);
    packet_t p;
    route_t  route_in;
    route_in = force_route_valid ? force_route : random_route();
    p.route_in = route_in;
    p.out = route_in[TURN_W-1:0];
    p.flow_seq = flow_count.exists(longint'(route_in)) ? flow_count[longint'(route_in)] : 0;
    flow_count[longint'(route_in)] = p.flow_seq + 1;
    p.hdr.crc = 16'($urandom());
    p.hdr.fseq = 12'($urandom());
    p.hdr.len = plen_t'(len);
    p.hdr.route = route_in >> TURN_W;
    p.queue = expected_queue(route_in);
    p.cells = cells_for(len);
    p.crc = $urandom();
    p.bad = force_bad || ($urandom_range(0, 99) < bad_percent);
    p.nulled = 0;
    p.bad_known = 0;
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
    cfg.residency = RESIDENCY_W'(DEF_RESIDENCY);
    cfg.retrain_limit = 4'(DEF_RETRAIN_LIMIT);
    cfg.port_rst = '0;
    cfg.port_rst_next = '0;
    cfg.port_fence = '0;
    cfg.iso_en = 1'b0;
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
          rx_stage_fits = int'(bufstat.avail_cells) >= rx_packet.cells;
          rx_stage_reset = cfg.port_rst[PORT];
          for (int k = 0; k < NSAQ; k++) begin
            hold1[k] = m_valid[k] && !m_lost[k] && prefix_match(rx_packet.route_in, m_prefix[k]);
          end
          rx_abort_after = ($urandom_range(0, 99) < abort_percent) ? $urandom_range(0, len - 1) :
              len;
          rx_words_sent = 0;
          force_header = 0;
          force_route_valid = 0;
          force_bad = 0;
          rx_state = RX_RESP;
        end
      end
      RX_RESP: begin
        commit_stage();
        check(pkt.hdr_resp_valid === 1'b1, "response one cycle after the header");
        // A receiver in reset drops the response, so it is not checked in a reset cycle.
        if (!cfg.port_rst[PORT]) check(pkt.hdr_accept === rx_expect_accept, $sformatf(
              "accept %0b expected %0b (avail and bound rules), route %h len %0d queue %0d",
              pkt.hdr_accept,
              rx_expect_accept,
              rx_packet.route_in,
              rx_packet.hdr.len,
              rx_packet.queue
              ));
        if (!cfg.port_rst[PORT]) check(pkt.hdr_busy === rx_expect_busy, $sformatf(
              "busy %0b expected %0b", pkt.hdr_busy, rx_expect_busy));
        if (pkt.hdr_accept === 1'b1 && !cfg.port_rst[PORT]) accepted++;
        if (pkt.hdr_busy === 1'b1 && !cfg.port_rst[PORT]) busy_refusals++;
        rx_state = (pkt.hdr_accept === 1'b1 && !cfg.port_rst[PORT]) ? RX_WORDS : RX_IDLE;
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
          if (rx_packet.bad || aborted) begin
            bad_due = 1;
            bad_due_cycle = cycle + 1;
            bad_due_packet = rx_packet;
          end
          writing_active = 0;
          rx_gap = $urandom_range(1, 4);
          rx_state = RX_IDLE;
        end
      end
      default:  rx_state = RX_IDLE;
    endcase
  endtask

  // Commit stage: the queue comes from the model CAM at the start of this cycle with the lost
  // flags of the header cycle, the room from the figure shown in the header cycle, and the
  // bound from the SAQ's cells now. An entry lost in this cycle still takes the packet.
  task automatic commit_stage();
    int k;
    bit gone;
    bit lost;
    if (!rx_stage_reset) stage_cells_now = rx_packet.cells;
    rx_packet.queue = match_queue(rx_packet.route_in, m_lost_last);
    k = int'(rx_packet.queue) - IQ_SAQ_BASE;
    gone = cfg.port_rst[PORT] || rx_stage_reset;
    // The lookup trusts the CAM as the header's first stage saw it.
    lost = 0;
    for (int j = 0; j < NSAQ; j++) lost |= m_valid[j] && m_lost_last[j];
    rx_expect_busy = !gone && !fence_last[PORT]
        && (lost || side_fenced || (k >= 0 && s_saq_cells[k] + rx_packet.cells > SAQ_BOUND_CELLS));
    rx_expect_accept = !gone && !fence_last[PORT] && !rx_expect_busy
        && (k >= 0 || rx_stage_fits);
    if (!gone && !fence_last[PORT] && k >= 0
        && s_saq_cells[k] + rx_packet.cells > SAQ_BOUND_CELLS) begin
      e_bound   = 1;
      e_bound_k = k;
    end
    if (rx_expect_accept) begin
      queues[rx_packet.queue].push_back(rx_packet);
      model_used += rx_packet.cells;
      writing_active = 1;
      e_commit = 1;
      e_commit_q = rx_packet.queue;
      e_commit_cells = rx_packet.cells;
      commits++;
    end else if (!gone && !fence_last[PORT] && !rx_expect_busy) begin
      expected_credit_errors++;
    end
    check(obs.in_commit === rx_expect_accept && obs.in_refuse === !rx_expect_accept,
          "commit and refusal shown to the monitor");
    if (rx_expect_accept) begin
      check(
          obs.in_commit_q === rx_packet.queue && obs.in_commit_route === rx_packet.route_in
              && obs.in_commit_fseq === rx_packet.hdr.fseq
              && obs.in_commit_len === rx_packet.hdr.len,
          $sformatf(
          "monitor commit queue %0d route %h, expected %0d %h",
          obs.in_commit_q,
          obs.in_commit_route,
          rx_packet.queue,
          rx_packet.route_in
          ));
    end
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

  // BAD TRAILER RECORDS
  // The trailer reaches the buffer a cycle after the link shows it, and the port records it if
  // the packet is still queued after that cycle's grant and a record is free at its start.
  bit bad_due = 0;
  int bad_due_cycle;
  packet_t bad_due_packet;
  int records_in_use;
  int bad_drops = 0;
  int bad_delivered = 0;
  int bad_unrecorded = 0;

  function automatic int count_records();
    int n;
    n = 0;
    for (int q = 0; q < NIQ; q++) foreach (queues[q][i]) n += int'(queues[q][i].bad_known != 0);
    return n;
  endfunction

  task automatic record_bad();
    bit found;
    if (!bad_due || cycle != bad_due_cycle) return;
    bad_due = 0;
    found   = 0;
    foreach (queues[bad_due_packet.queue][i]) begin
      if (queues[bad_due_packet.queue][i].hdr === bad_due_packet.hdr) begin
        found = 1;
        if (records_in_use < BAD_RECORDS) queues[bad_due_packet.queue][i].bad_known = cycle + 1;
        else bad_unrecorded++;
      end
    end
    if (trace && found)
      $display("[%0d] bad trailer recorded, queue %0d", cycle, bad_due_packet.queue);
  endtask

  function automatic bit known_bad(input packet_t p);
    return p.bad_known != 0 && cycle >= p.bad_known;
  endfunction

  // ALLOCATOR MODEL
  // Requests are picked from eligible heads and resolve after a latency, as a grant, a
  // refusal or a grant to a fenced output. A queue is busy from the cycle after its pick
  // until and including the cycle its request resolves.
  int rq_q[$];
  int rq_due[$];
  int grant_latency_min = 1;
  int grant_latency_max = 3;
  int refuse_percent = 0;
  bit hold_requests = 0;  // requests in flight do not resolve
  bit refuse_next = 0;
  bit discard_next = 0;  // next grant is made with grant_discard
  bit pick_on_last = 0;  // stage 1 reads the eligibility of the previous cycle
  logic [NIQ-1:0] busy_vec;
  int granted_now;  // queue granted in this cycle, or -1
  int model_refusals = 0;
  int grant_discards = 0;

  task automatic drive_busy();
    busy_vec = '0;
    foreach (rq_q[i]) busy_vec[rq_q[i]] = 1'b1;
    req.head_busy = busy_vec;
  endtask

  function automatic bit pending_request(input int q);
    foreach (rq_q[i]) if (rq_q[i] == q) return 1;
    return 0;
  endfunction

  task automatic drive_grant();
    iq_t choices[$];
    req.grant_valid = 1'b0;
    req.grant_discard = 1'b0;
    granted_now = -1;

    // resolve the oldest request that is due
    if (rq_q.size() > 0 && rq_due[0] <= cycle && !hold_requests) begin
      int q;
      q = rq_q.pop_front();
      void'(rq_due.pop_front());
      if (cfg.port_rst[PORT]) begin
        // the allocator drops requests of a port in reset
      end else if (refuse_next || cfg.port_fence[PORT] || $urandom_range(
              0, 99
          ) < refuse_percent) begin
        refuse_next = 0;
        model_refusals++;
      end else begin
        check(req.head_valid[q] === 1'b1, $sformatf("head of queue %0d kept for its request", q));
        req.grant_q = iq_t'(q);
        req.grant_valid = 1'b1;
        req.grant_discard = discard_next
            || (queues[q].size() > 0 && cfg.port_fence[queues[q][0].out]);
        discard_next = 0;
        granted_now = q;
        grants++;
        if (queues[q].size() == 0) begin
          fail($sformatf("granted queue %0d is empty in the model", q));
        end else if (req.grant_discard) begin
          grant_discards++;
        end else begin
          take_head(q);
        end
      end
    end

    // pick a new request
    if (!grant_enable || cfg.port_rst[PORT]) return;
    if ((grants - grant_discards - dones) + rq_q.size() >= XFER_PEND) return;
    if ($urandom_range(0, 99) >= grant_percent) return;
    for (int q = 0; q < NIQ; q++) begin
      if (req.head_valid[q] && (pick_on_last ? eligible_last[q] : req.head_eligible[q])
          && grant_mask[q] && !pending_request(
              q
          ) && q != granted_now) begin
        choices.push_back(iq_t'(q));
      end
    end
    if (choices.size() == 0) return;
    rq_q.push_back(int'(grant_prefer_high ? choices[choices.size()-1] : choices[$urandom_range(
                   0, choices.size()-1)]));
    rq_due.push_back(cycle + $urandom_range(grant_latency_min, grant_latency_max));
  endtask

  task automatic take_head(input int q);
    packet_t p;
    longint  flow;
    e_deq = 1;
    e_deq_q = iq_t'(q);
    p = queues[q][0];
    flow = longint'(p.route_in);
    if (flow_granted.exists(flow) && flow_granted[flow] >= p.flow_seq) begin
      reorders++;
      if (!order_fault_expected) begin
        fail($sformatf(
             "flow %h packet %0d granted after packet %0d",
             p.route_in,
             p.flow_seq,
             flow_granted[flow]
             ));
      end
    end
    flow_granted[flow] = p.flow_seq;
    unreleased[q] += p.cells;
    transfers.push_back(queues[q].pop_front());
  endtask

  // HEAD CHECKS
  int head_timer[NIQ];  // cycles the head has been shown since the queue's last dequeue
  bit eligible_now[NIQ];
  bit eligible_last[NIQ];
  bit doomed_now[NIQ];
  bit doomed_last[NIQ];
  bit head_fenced_now[NIQ];  // drop reasons of each head, as this cycle shows them
  bit head_fenced_last[NIQ];
  bit head_expired_now[NIQ];
  bit head_expired_last[NIQ];
  bit head_bad_now[NIQ];
  bit head_bad_last[NIQ];

  task automatic check_heads();
    for (int q = 0; q < NIQ; q++) begin
      // The heads follow a port reset from its second cycle.
      if (req.head_valid[q] === 1'b1 && !cfg.port_rst[PORT]) begin
        if (queues[q].size() == 0) begin
          fail($sformatf("queue %0d shows a head but the model queue is empty", q));
        end else begin
          check(
              req.head_route[q] === queues[q][0].hdr.route && req.head_len[q] === queues[q][0].hdr.len
                && req.head_out[q] === queues[q][0].out,
              $sformatf(
              "queue %0d head route %h len %0d out %0d, expected %h %0d %0d",
              q,
              req.head_route[q],
              req.head_len[q],
              req.head_out[q],
              queues[q][0].hdr.route,
              queues[q][0].hdr.len,
              queues[q][0].out
              ));
        end
      end
      if (req.head_valid[q] === 1'b1 && queues[q].size() > 0 && !cfg.port_rst[PORT]) begin
        bit ready;
        bit expired;
        bit fenced;
        bit bad;
        ready = (q < NDQ) || !(m_blocked[q-NDQ] || m_xoff[q-NDQ]);
        expired = hol_timeout_last != 0 && head_timer[q] >= int'(hol_timeout_last);
        fenced = fence_last[queues[q][0].out] || fence_last[PORT];
        bad = known_bad(queues[q][0]);
        // A head doomed in the cycle before may be waiting for its drop, which keeps it
        // ineligible for that one cycle even if its fence has just been cleared.
        check(req.head_eligible[q] === (ready && !expired && !fenced && !bad && !side_fenced)
              || (doomed_last[q] && req.head_eligible[q] === 1'b0),
              $sformatf(
              "queue %0d eligible %b, model ready %b timed out %b fenced %b bad %b flush %b",
              q,
              req.head_eligible[q],
              ready,
              expired,
              fenced,
              bad,
              side_fenced
              ));
      end
      eligible_now[q] = req.head_eligible[q] === 1'b1;
      head_fenced_now[q] = queues[q].size() > 0
          && (fence_last[queues[q][0].out] || fence_last[PORT]);
      head_expired_now[q] = hol_timeout_last != 0 && head_timer[q] >= int'(hol_timeout_last);
      head_bad_now[q] = queues[q].size() > 0 && known_bad(queues[q][0]);
      doomed_now[q] = req.head_valid[q] === 1'b1 && queues[q].size() > 0
          && (head_fenced_now[q] || head_expired_now[q] || head_bad_now[q]);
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
    check(beat.port === transfers[0].out, "beat port is the destination output");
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
    end else if (transfers[0].nulled) begin
      check(beat.sop === 1'b0 && beat.eop === 1'b1 && beat.bad === 1'b1,
            "packet granted before a flush ends with a bad eop");
      if (handshake) begin
        done_next = 1;
        in_packet = 0;
        nulled_seen++;
        void'(transfers.pop_front());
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
          done_next = 1;
          in_packet = 0;
          delivered++;
          if (p.bad) bad_delivered++;
          if (p.queue >= iq_t'(NDQ)) saq_delivered++;
          void'(transfers.pop_front());
          back_to_back_due = transfers.size() > 0;
        end
      end
    end
  endtask

  // OTHER OUTPUT CHECKS
  int stat_drops = 0;
  int expected_stat_drops = 0;
  int walk_drops = 0;
  int expected_walk_drops = 0;
  int timeouts = 0;
  int expected_timeout_events = 0;
  int seen_timeout_events = 0;
  int expected_fence_events = 0;
  int seen_fence_events = 0;
  int expected_flush_events = 0;
  int seen_flush_events = 0;
  int expected_lost_events = 0;
  int seen_lost_events = 0;
  int seen_drop_events[NIQ];  // HOL_TIMEOUT and FENCED_DROP by queue
  bit buf_events_on = 0;  // forced buffer events may be seen
  int seen_buf_events = 0;

  task automatic check_misc();
    if (done_now) check(req.xfer_done === 1'b1, "xfer_done in the cycle after the eop beat");
    done_now  = done_next;
    done_next = 0;
    if (req.xfer_done === 1'b1) dones++;
    check(dones + grant_discards <= grants, "no more done reports than grants");
    if (req.grant_valid === 1'b1 && dut.u_dequeue.u_head.droppable != '0) coincide++;
    if (req.grant_valid === 1'b1 && dut.u_dequeue.u_head.expired[req.grant_q] === 1'b1)
      coincide_timeout++;
    if (stat.in_drop === 1'b1) stat_drops++;
    if (obs.in_drop === 1'b1) check_drop();
    check_frees();
    if (drop_err.ev.valid === 1'b1) begin
      if (trace) $display("[%0d] discard event %s", cycle, drop_err.ev.code.name());
      if (drop_err.ev.unit == UNIT_INQ
          && drop_err.ev.code inside {ERR_HOL_TIMEOUT, ERR_FENCED_DROP})
        drop_event(drop_err.ev);
      else
        fail($sformatf(
             "unexpected discard event code %0d unit %0d", drop_err.ev.code, drop_err.ev.unit));
    end
    if (err.ev.valid === 1'b1) begin
      if (trace) $display("[%0d] error event %s", cycle, err.ev.code.name());
      if (err.ev.code == ERR_CREDIT && err.ev.unit == UNIT_INQ) seen_credit_errors++;
      else if (err.ev.code == ERR_CAM_PARITY && err.ev.unit == UNIT_INQ) seen_parity_errors++;
      else if (err.ev.code == ERR_CAM_LOST && err.ev.unit == UNIT_INQ) seen_lost_events++;
      else if (err.ev.code == ERR_HOL_TIMEOUT && err.ev.unit == UNIT_INQ) drop_event(err.ev);
      else if (err.ev.code == ERR_FENCED_DROP && err.ev.unit == UNIT_INQ) drop_event(err.ev);
      else if (err.ev.code == ERR_DATA_SBE && err.ev.unit == UNIT_INQ && buf_events_on)
        seen_buf_events++;
      else if (err.ev.code == ERR_FLUSH_DROP && err.ev.unit == UNIT_INQ) seen_flush_events++;
      else if (err.ev.code == ERR_ALLOC_REFUSED && err.ev.unit == UNIT_INQ) begin
        seen_refusals++;
        if (refusals.size() == 0) begin
          fail("ALLOC_REFUSED with no refusal in the model");
        end else begin
          prefix_t r;
          r = refusals.pop_front();
          check(err.ev.addr === ERR_ADDR_W'(r.prefix) && err.ev.syndrome === ERR_SYND_W'(r.len),
                $sformatf(
                "refused prefix %h/%0d expected %h/%0d",
                err.ev.addr,
                err.ev.syndrome,
                ERR_ADDR_W'(r.prefix),
                r.len
                ));
        end
      end else
        fail($sformatf("unexpected error event code %0d unit %0d", err.ev.code, err.ev.unit));
    end
  endtask

  task automatic drop_event(input err_event_t ev);
    if (ev.code == ERR_HOL_TIMEOUT) seen_timeout_events++;
    else seen_fence_events++;
    if (int'(ev.addr) < NIQ) seen_drop_events[int'(ev.addr)]++;
    else fail($sformatf("%s event for queue %0d", ev.code.name(), ev.addr));
  endtask

  // A drop names its queue, and the model checks that the head may go: a grant to a fenced
  // output, or a head fenced, timed out or known bad with no request and ineligible for two
  // cycles. The head is dropped for the reason it had in the cycle before the drop, which
  // may have gone by the drop cycle (a fence just cleared, a timeout just turned off).
  int reason_gone_drops = 0;

  task automatic check_drop();
    int q;
    packet_t p;
    bit by_grant;
    bit fenced;
    bit expired;
    bit bad;
    if (dut.walk_valid === 1'b1) begin
      walk_drops++;
      if (dut.u_dequeue.drop_counted) expected_stat_drops++;
      return;
    end
    q = int'(obs.in_drop_q);
    if (queues[q].size() == 0) begin
      fail($sformatf("drop from queue %0d, which is empty in the model", q));
      return;
    end
    p = queues[q][0];
    check(obs.in_drop_route === p.route_in && obs.in_drop_fseq === p.hdr.fseq, $sformatf(
          "dropped route %h expected %h", obs.in_drop_route, p.route_in));
    by_grant = req.grant_valid === 1'b1 && req.grant_discard === 1'b1 && int'(req.grant_q) == q;
    fenced = head_fenced_last[q];
    expired = head_expired_last[q];
    bad = head_bad_last[q];
    if (!by_grant && !head_fenced_now[q] && !head_expired_now[q] && !head_bad_now[q]) begin
      reason_gone_drops++;
    end
    if (by_grant) begin
      expected_fence_events++;
    end else begin
      check(fenced || expired || bad, $sformatf(
            "queue %0d head dropped, neither fenced, timed out nor known bad", q));
      check(!busy_vec[q] && !eligible_now[q] && !eligible_last[q], $sformatf(
            "queue %0d head dropped with busy %b eligible %b, %b before",
            q,
            busy_vec[q],
            eligible_now[q],
            eligible_last[q]
            ));
      if (expired && !fenced) begin
        expected_timeout_events++;
        timeouts++;
      end else if (fenced) begin
        expected_fence_events++;
      end else begin
        bad_drops++;
      end
    end
    if (trace) $display("[%0d] drop queue %0d route %h grant %b", cycle, q, p.route_in, by_grant);
    void'(queues[q].pop_front());
    unreleased[q] += p.cells;
    discard_wait.push_back(p);
    e_deq   = 1;
    e_deq_q = iq_t'(q);
    drops++;
    expected_stat_drops++;
  endtask

  // The cells of a packet that was sent or dropped stay in use, and in their SAQ, until the
  // buffer returns them, one a cycle, each naming the queue of its packet. The model takes the
  // cycle of each return from the buffer and checks that its queue has such a cell.
  task automatic check_frees();
    if (dut.u_xfer.discard_taken === 1'b1) begin
      if (discard_wait.size() == 0) fail("discard started with no dropped packet waiting");
      else void'(discard_wait.pop_front());
    end
    if (dut.u_cbuf.release_valid === 1'b1 && !cfg.port_rst[PORT]) begin
      int q;
      q = int'(dut.u_cbuf.release_q);
      if (q >= NIQ || unreleased[q] == 0) begin
        fail($sformatf("buffer returns a cell of queue %0d, which has none out", q));
      end else begin
        unreleased[q]--;
        model_used--;
      end
    end
  endtask

  function automatic int unreleased_cells();
    int n;
    n = 0;
    for (int q = 0; q < NIQ; q++) n += unreleased[q];
    return n;
  endfunction

  task automatic update_timers();
    if (obs.in_drop === 1'b1) drop_skip = 6;
    else if (drop_skip > 0) drop_skip--;
    for (int q = 0; q < NIQ; q++) begin
      if (req.head_valid[q] === 1'b1 && !(e_deq && int'(e_deq_q) == q)) head_timer[q]++;
      else head_timer[q] = 0;
      eligible_last[q] = eligible_now[q];
      doomed_last[q] = doomed_now[q];
      head_fenced_last[q] = head_fenced_now[q];
      head_expired_last[q] = head_expired_now[q];
      head_bad_last[q] = head_bad_now[q];
    end
  endtask

  // ISOLATION MODEL
  task automatic model_reset();
    m_req = 0;
    m_last_set = -1;
    for (int k = 0; k < NSAQ; k++) begin
      m_valid[k] = 0;
      m_lost[k] = 0;
      hold2[k] = 0;
      m_blocked[k] = 0;
      m_xoff[k] = 0;
      m_link_xoff[k] = 0;
      m_xoff_owed[k] = 0;
      m_xon_owed[k] = 0;
      m_gap[k] = CTRL_MIN_GAP;
    end
    for (int q = 0; q < NIQ; q++) begin
      m_enq[q] = 0;
      m_deq[q] = 0;
    end
    for (int o = 0; o < NPORT; o++) m_detect[o] = 0;
    m_refresh = 0;
    last_word_xoff.delete();
    xoff_taken_at.delete();
    xon_taken.delete();
  endtask

  function automatic int sum_cells(input packet_t list[$]);
    int n;
    n = 0;
    foreach (list[i]) n += list[i].cells;
    return n;
  endfunction

  task automatic snapshot();
    int reserved;
    for (int q = 0; q < NIQ; q++) begin
      s_qcells[q] = sum_cells(queues[q]);
      s_qpkts[q]  = queues[q].size();
    end
    reserved = 0;
    for (int k = 0; k < NSAQ; k++) begin
      s_saq_cells[k] = s_qcells[IQ_SAQ_BASE+k] + unreleased[IQ_SAQ_BASE+k];
      if (m_valid[k] && s_saq_cells[k] < SAQ_BOUND_CELLS)
        reserved += SAQ_BOUND_CELLS - s_saq_cells[k];
      if (s_saq_cells[k] > max_saq_cells) max_saq_cells = s_saq_cells[k];
      check(s_saq_cells[k] <= SAQ_BOUND_CELLS, $sformatf(
            "SAQ %0d holds %0d cells", k, s_saq_cells[k]));
    end
    // The port shows last cycle's figure less a header or a new reserve taken in that cycle.
    s_free_now = IN_CELLS - model_used - reserved;
    s_avail_now = s_free_now < 0 ? 0 : s_free_now;
    s_avail = s_avail_next;
    for (int k = 0; k < NSAQ; k++) hold1[k] = 0;
    stage_cells_now = 0;
    e_alloc = 0;
    e_commit = 0;
    e_bound = 0;
    e_deq = 0;
    e_notify = 0;
    e_ack = 0;
  endtask

  function automatic bit detect_exact(input int o);
    for (int k = 0; k < NSAQ; k++) begin
      if (m_valid[k] && !m_lost[k] && m_prefix[k].len == turns_t'(1)
          && m_prefix[k].prefix[TURN_W-1:0] == port_t'(o))
        return 1;
    end
    return 0;
  endfunction

  // Upstream word owed at the start of the cycle: XON, then XOFF, each past its gap, lowest first.
  function automatic bit owed_word(output bit xon, output int index);
    xon   = 0;
    index = 0;
    for (int k = 0; k < NSAQ; k++) begin
      if (m_xon_owed[k] && m_gap[k] >= CTRL_MIN_GAP) begin
        xon   = 1;
        index = k;
        return 1;
      end
    end
    for (int k = 0; k < NSAQ; k++) begin
      if (m_xoff_owed[k] && m_gap[k] >= CTRL_MIN_GAP) begin
        index = k;
        return 1;
      end
    end
    return 0;
  endfunction

  // Plays flow control taking the XOFF and XON requests. The acknowledge comes from a flop
  // that sees the request one cycle earlier and is never up two cycles running, and the word
  // shown in the cycle of the acknowledge is taken. A draw below ack_percent stands for the
  // cycles in which flow control has room for the word.
  task automatic drive_ack();
    bit xon;
    int index;
    bit owed;
    bufstat.xoff_ack = ack_next;
    owed = owed_word(xon, index);
    check(bufstat.xoff_req === owed, $sformatf("xoff_req %b, model owes %b", bufstat.xoff_req, owed
          ));
    check(!req_last || bufstat.xoff_req === 1'b1, "xoff_req withdrawn before its acknowledge");
    check(!ack_next || bufstat.xoff_req === 1'b1, "xoff_ack with no request up");
    req_last = bufstat.xoff_req === 1'b1 && !ack_next;
    ack_next = bufstat.xoff_req === 1'b1 && !ack_next && $urandom_range(0, 99) < ack_percent;
    if (owed) begin
      check(bufstat.xoff_xon === xon && bufstat.xoff_prefix === m_prefix[index], $sformatf(
            "upstream word xon %b prefix %h/%0d, expected xon %b for SAQ %0d %h/%0d",
            bufstat.xoff_xon,
            bufstat.xoff_prefix.prefix,
            bufstat.xoff_prefix.len,
            xon,
            index,
            m_prefix[index].prefix,
            m_prefix[index].len
            ));
    end
    if (bufstat.xoff_req === 1'b1 && bufstat.xoff_ack === 1'b1) begin
      longint key;

      // XOFF gap of the word taken, whatever the model owes
      key = longint'(bufstat.xoff_prefix);
      if (bufstat.xoff_xon === 1'b1) begin
        xon_taken[key] = 1;
      end else begin
        if (xoff_taken_at.exists(key) && !xon_taken[key]) begin
          check(cycle - xoff_taken_at[key] >= CTRL_MIN_GAP, $sformatf(
                "XOFF for %h/%0d %0d cycles after the last one, with no XON between",
                bufstat.xoff_prefix.prefix, bufstat.xoff_prefix.len, cycle - xoff_taken_at[key]));
        end
        xoff_taken_at[key] = cycle;
        xon_taken[key] = 0;
      end

      if (owed) begin
        e_ack = 1;
        e_ack_xon = xon;
        e_ack_k = index;
        if (xon) xon_words++;
        else xoff_words++;
        last_word_xoff[longint'(m_prefix[index])] = !xon;
      end
    end
  endtask

  // Plays the notification bus with internal XOFF and XON events.
  task automatic drive_notify();
    notify.valid = 1'b0;
    if (notify_pending) begin
      notify_event(notify_next_prefix, notify_next_xon, notify_next_sender);
      notify_pending = 0;
      return;
    end
    if (draining) begin
      for (int k = 0; k < NSAQ; k++) begin
        if (m_valid[k] && m_xoff[k]) begin
          notify_event(m_prefix[k], 1, port_t'($urandom_range(0, NPORT - 1)));
          return;
        end
      end
      return;
    end
    if ($urandom_range(0, 99) >= notify_percent) return;
    notify_event(random_notify_prefix(), $urandom_range(0, 99) < 45, ($urandom_range(0, 99
                 ) < 70) ? port_t'(PORT) : port_t'($urandom_range(0, NPORT - 1)));
  endtask

  function automatic prefix_t random_notify_prefix();
    int choice;
    route_t route;
    choice = $urandom_range(0, 99);
    if (choice < 40) begin
      for (int k = 0; k < NSAQ; k++) begin
        int j;
        j = (k + $urandom_range(0, NSAQ - 1)) % NSAQ;
        if (m_valid[j] && m_prefix[j].len > 1) return m_prefix[j];
      end
    end
    route = random_route();
    if (choice >= 97) return make_prefix(0, route);
    return make_prefix($urandom_range(2, 3), route);
  endfunction

  task automatic notify_event(input prefix_t prefix, input bit xon, input port_t sender);
    notify.valid = 1'b1;
    notify.xon = xon;
    notify.prefix = prefix;
    notify.sender = sender;
    e_notify = 1;
    e_notify_xon = xon;
    e_notify_prefix = prefix;
    e_notify_sender = sender;
  endtask

  // Compares what the port shows of the isolation state at the start of the cycle.
  int avail_skip = 0;  // the model does not time the flush and rebuild
  int drop_skip = 0;

  task automatic check_iso();
    logic [NSAQ-1:0] valid;
    for (int k = 0; k < NSAQ; k++) valid[k] = m_valid[k];
    check(stat.in_saq_valid === valid, $sformatf(
          "SAQs in use %b, model %b", stat.in_saq_valid, valid));
    if (side_fenced || dut.buf_ready !== 1'b1) avail_skip = 3;
    else if (avail_skip > 0) avail_skip--;
    if (iso_checks && avail_skip == 0 && drop_skip == 0) begin
      check(int'(bufstat.avail_cells) == shown_of(s_avail), $sformatf(
            "avail %0d, model %0d", bufstat.avail_cells, shown_of(s_avail)));
    end else if (iso_checks && avail_skip == 0) begin
      check(int'(bufstat.avail_cells) <= shown_of(s_avail), $sformatf(
            "avail %0d above the model's %0d after a drop", bufstat.avail_cells, shown_of(s_avail)
            ));
    end
  endtask

  // Flow control is shown 40 cells fewer while a request is in its second cycle.
  function automatic int shown_of(input int avail);
    if (!m_req) return avail;
    return avail > SAQ_BOUND_CELLS ? avail - SAQ_BOUND_CELLS : 0;
  endfunction

  // Applies one cycle of allocation, marker, Xoff and release rules to the model.
  task automatic model_update();
    bit notify_ok;
    prefix_t masked;
    bit exact[NSAQ];
    bit hit;
    bit notify_alloc;
    bit detect_raise;
    int detect_port;
    bit want;
    bit from_notify;
    prefix_t alloc_prefix;
    int slot;
    bit allocate;
    bit req_exact;
    bit req_live[NSAQ];
    int bound;
    bit req_xoff;
    int parent;
    int parent_len;
    bit parent_commit;
    bit parent_idle;
    bit commit_hit[NSAQ];
    int released;
    bit unblock[NSAQ];
    bit tick;
    logic [NPORT-1:0] gone;

    gone = cfg.port_rst | cfg.port_fence;
    notify_ok = e_notify && e_notify_prefix.len != 0 && e_notify_prefix.len <= turns_t'(NTURN);
    masked = make_prefix(int'(e_notify_prefix.len), e_notify_prefix.prefix);
    hit = 0;
    for (int k = 0; k < NSAQ; k++) begin
      exact[k] = notify_ok && m_valid[k] && !m_lost[k] && m_prefix[k] == masked;
      hit |= exact[k];
      commit_hit[k] = e_commit && e_commit_q == iq_t'(IQ_SAQ_BASE + k);
    end
    notify_alloc = notify_ok && !e_notify_xon && !hit && e_notify_sender == port_t'(PORT) && cfg.iso_en;

    // detection
    detect_raise = e_commit && e_commit_q < iq_t'(NDQ) && cfg.iso_en
        && s_qcells[e_commit_q] + e_commit_cells >= int'(cfg.xoff_cells)
        && !detect_exact(int'(e_commit_q));
    detect_port = -1;
    for (int o = NPORT - 1; o >= 0; o--) if (m_detect[o]) detect_port = o;

    // allocation request, first cycle
    want = 0;
    from_notify = 0;
    if (notify_alloc) begin
      want = 1;
      from_notify = 1;
      alloc_prefix = masked;
    end else if (detect_port >= 0) begin
      alloc_prefix = make_prefix(1, route_t'(detect_port));
      want = cfg.iso_en && !detect_exact(detect_port);
    end

    // second cycle: the CAM as it stands now, the reserve against what flow control may
    // have promised, including a raise made last cycle from the figure it was shown
    req_exact = 0;
    for (int k = 0; k < NSAQ; k++) begin
      req_live[k] = m_valid[k] && (k == m_last_set || !m_req_lost[k]);
      if (m_req) req_exact |= req_live[k] && m_prefix[k] == m_req_prefix;
    end
    slot = -1;
    for (int k = NSAQ - 1; k >= 0; k--) if (!m_valid[k]) slot = k;
    bound = promised_last;
    if (window_last > bound) bound = window_last;
    if (window_before > bound) bound = window_before;
    allocate = m_req && cfg.iso_en && !req_exact && slot >= 0
        && int'(dut.avail_cells) >= SAQ_BOUND_CELLS + bound;
    e_alloc = allocate;
    refused_now = 0;
    if (m_req && cfg.iso_en && !req_exact && !allocate) begin
      refusals.push_back(m_req_prefix);
      refused_allocs++;
      refused_now = 1;
    end
    req_xoff = m_req_notify;
    if (notify_ok && masked == m_req_prefix) req_xoff = !e_notify_xon;

    // marker parent
    parent = 0;
    parent_len = 0;
    if (m_req) begin
      parent = int'(m_req_prefix.prefix[TURN_W-1:0]);
      for (int k = 0; k < NSAQ; k++) begin
        if (req_live[k] && m_prefix[k].len < m_req_prefix.len && prefix_match(
                m_req_prefix.prefix, m_prefix[k]
            ) && int'(m_prefix[k].len) > parent_len) begin
          parent = IQ_SAQ_BASE + k;
          parent_len = int'(m_prefix[k].len);
        end
      end
    end
    parent_commit = e_commit && e_commit_q == iq_t'(parent);
    parent_idle = m_enq[parent] == m_deq[parent] && !parent_commit
        && !(parent >= IQ_SAQ_BASE && m_blocked[parent-IQ_SAQ_BASE]);

    // release
    released = -1;
    for (int k = NSAQ - 1; k >= 0; k--) begin
      if (m_valid[k] && s_qpkts[IQ_SAQ_BASE+k] == 0 && s_saq_cells[k] == 0 && !commit_hit[k]
          && !hold1[k] && !hold2[k]
          && !m_blocked[k] && !m_xoff[k] && !m_link_xoff[k] && !m_xon_owed[k] && !m_xoff_owed[k]
          && !(exact[k] && !e_notify_xon)) begin
        released = k;
      end
    end

    // markers
    for (int k = 0; k < NSAQ; k++) begin
      unblock[k] = m_blocked[k] && m_deq[m_parent[k]] >= m_tag[k]
          && !(m_parent[k] >= IQ_SAQ_BASE && m_blocked[m_parent[k]-IQ_SAQ_BASE]);
    end

    // internal Xoff flags
    for (int k = 0; k < NSAQ; k++) begin
      if (allocate && slot == k) m_xoff[k] = req_xoff;
      else if (m_valid[k] && (gone[m_prefix[k].prefix[TURN_W-1:0]] || m_lost[k])) m_xoff[k] = 0;
      else if (exact[k]) m_xoff[k] = !e_notify_xon;
    end

    // link Xoff
    tick = cfg.refresh_cycles != 0 && m_refresh >= int'(cfg.refresh_cycles) - 1;
    for (int k = 0; k < NSAQ; k++) begin
      bit enter;
      bit leave;
      bit resend;
      bit gap_open;
      bit xon_held;
      enter = commit_hit[k] && !m_link_xoff[k]
          && s_saq_cells[k] + e_commit_cells >= int'(cfg.xoff_cells);
      leave = m_link_xoff[k] && !commit_hit[k] && s_saq_cells[k] <= int'(cfg.xon_cells);
      resend = m_link_xoff[k] && !leave && (tick || commit_hit[k] || (e_bound && e_bound_k == k));
      gap_open = m_gap[k] >= CTRL_MIN_GAP;
      xon_held = m_xon_owed[k] && !(e_ack && e_ack_xon && e_ack_k == k);
      if (e_ack && e_ack_k == k) begin
        if (e_ack_xon) m_xon_owed[k] = 0;
        else m_xoff_owed[k] = 0;
      end
      if (enter && xon_held && bufstat.xoff_req === 1'b1 && bufstat.xoff_xon === 1'b1
          && bufstat.xoff_prefix === m_prefix[k]) begin
        reentries_requested++;
      end
      if (enter) begin
        m_link_xoff[k] = 1;
        m_xoff_owed[k] = 1;
        m_xon_owed[k] = 0;
      end else if (leave) begin
        m_link_xoff[k] = 0;
        m_xoff_owed[k] = 0;
        m_xon_owed[k]  = 1;
      end else if (resend) begin
        m_xoff_owed[k] = 1;
      end

      // A SAQ that comes back while its XON is owed never left link Xoff upstream.
      if (enter && !xon_held) m_gap[k] = CTRL_MIN_GAP;
      else if (e_ack && !e_ack_xon && e_ack_k == k) m_gap[k] = 0;
      else if (!gap_open) m_gap[k]++;
    end
    m_refresh = tick ? 0 : m_refresh + 1;

    // blocking
    for (int k = 0; k < NSAQ; k++) begin
      if (allocate && slot == k) begin
        m_blocked[k] = !parent_idle;
        m_parent[k] = parent;
        m_tag[k] = m_enq[parent] + int'(parent_commit);
      end else if (unblock[k]) begin
        m_blocked[k] = 0;
      end
    end

    // detection requests
    if (!notify_alloc && detect_port >= 0) m_detect[detect_port] = 0;
    if (detect_raise) m_detect[e_commit_q] = 1;

    // counts
    if (e_commit) m_enq[e_commit_q]++;
    if (e_deq) m_deq[e_deq_q]++;

    // entries
    if (released >= 0) begin
      check(!(last_word_xoff.exists(longint'(m_prefix[released])
            ) && last_word_xoff[longint'(m_prefix[released])]), "released SAQ has sent its XON");
      m_valid[released] = 0;
      m_lost[released]  = 0;
      releases++;
      if (trace) $display("[%0d] model release SAQ %0d", cycle, released);
    end
    if (allocate) begin
      m_valid[slot]  = 1;
      m_lost[slot]   = 0;
      m_prefix[slot] = m_req_prefix;
      allocations++;
      if (trace) begin
        $display("[%0d] model allocate SAQ %0d prefix %h/%0d parent %0d blocked %b xoff %b", cycle,
                 slot, m_req_prefix.prefix, m_req_prefix.len, parent, m_blocked[slot],
                 m_xoff[slot]);
      end
    end

    // the request moves to its second cycle
    m_req = want;
    m_req_notify = from_notify;
    m_req_prefix = alloc_prefix;
    for (int k = 0; k < NSAQ; k++) m_req_lost[k] = m_lost[k];
    m_last_set = allocate ? slot : -1;
  endtask

  // CYCLE LOOP
  // Controls change just after the clock edge, so every check below sees this cycle's values.
  task automatic cycle_body();
    cycle++;
    if (!rst_n) return;
    if (cfg.port_rst_next[PORT] && !cfg.port_rst[PORT]) reset_model();
    cfg.port_rst = cfg.port_rst_next;
    cfg.port_rst_next = want_other_rst;
    cfg.port_rst_next[PORT] = want_rst;
    fence_last = cfg.port_fence;
    cfg.port_fence = want_fence;
    hol_timeout_last = cfg.hol_timeout;
    cfg.iso_en = cfg_iso_en;
    cfg.xoff_cells = cfg_xoff_cells;
    cfg.xon_cells = cfg_xon_cells;
    cfg.refresh_cycles = cfg_refresh_cycles;
    cfg.hol_timeout = cfg_hol_timeout;
    m_lost_last = m_lost;
    if (flip_now) flip_copies();
    if (fault_now) force dut.u_cbuf.fault = 1'b1;
    else if (fault_forced) release dut.u_cbuf.fault;
    fault_forced = fault_now;
    fault_now = 0;
    if (buf_event_now) begin
      force dut.buf_err = buf_event;
      buf_event_cycles++;
    end
    else if (buf_event_forced) release dut.buf_err;
    buf_event_forced = buf_event_now;
    bufstat.promised_cells = cell_cnt_t'(promised);
    #1;
    snapshot();
    side_fenced = dut.side_busy === 1'b1;
    drive_busy();
    if (cfg.port_rst[PORT]) model_reset();
    if (!cfg.port_rst[PORT]) begin
      check(int'(bufstat.avail_cells) <= IN_CELLS - model_used, $sformatf(
            "avail %0d above %0d free in the model", bufstat.avail_cells, IN_CELLS - model_used));
    end
    beat.ready = ($urandom_range(0, 99) < ready_percent);
    if (!cfg.port_rst[PORT]) drive_notify();
    else notify.valid = 1'b0;
    drive_rx();
    #1;
    check_heads();
    records_in_use = count_records();
    drive_grant();
    record_bad();
    if (!cfg.port_rst[PORT]) begin
      drive_ack();
      check_iso();
    end else begin
      bufstat.xoff_ack = 1'b0;
      ack_next = 0;
      req_last = 0;
    end
    #1;
    check_beat();
    check_misc();
    if (!cfg.port_rst[PORT]) model_update();
    if (dut.buf_flush === 1'b1) model_flush();
    fc_update();
    window_before = window_last;
    window_last = int'(bufstat.avail_cells) < int'(cfg.credit_window) ? int'(bufstat.avail_cells) :
        int'(cfg.credit_window);
    promised_last = int'(bufstat.promised_cells);
    update_timers();
    for (int k = 0; k < NSAQ; k++) begin
      hold2[k] = pkt.hdr_valid === 1'b1 && !cfg.port_rst[PORT] && m_valid[k] && !m_lost[k]
          && prefix_match(rx_packet.route_in, m_prefix[k]);
    end

    // next value of the available cells register
    s_avail_next = s_avail_now;
    if (pkt.hdr_valid === 1'b1) s_avail_next -= cells_for(int'(pkt.hdr.len));
    if (stage_cells_now > 0) s_avail_next -= stage_cells_now;
    if (e_alloc) s_avail_next -= SAQ_BOUND_CELLS;
    if (s_avail_next < 0 || cfg.port_rst[PORT] || side_fenced || dut.buf_ready !== 1'b1) begin
      s_avail_next = 0;
    end
  endtask

  // FLOW CONTROL MODEL
  // Plays the credit limit of flow control where a test needs it. The limit follows the
  // available cells that the port shows, within the window, and the promised figure is formed
  // from the limit and the received count of six cycles earlier.
  localparam int PROMISE_LAG_CYCLES = 6;
  bit fc_on = 0;
  int fc_limit = 0;
  int fc_received = 0;
  int fc_lag[PROMISE_LAG_CYCLES];
  int fc_excess = 0;  // cycles that start with more cells promised than free
  int fc_worst = 0;  // largest excess seen, in cells

  task automatic fc_start();
    int window;
    window = int'(cfg.credit_window);
    fc_limit = fc_received + (int'(bufstat.avail_cells) < window ? int'(bufstat.avail_cells) : window);
    for (int i = 0; i < PROMISE_LAG_CYCLES; i++) fc_lag[i] = fc_received;
    promised = fc_limit - fc_received;
    fc_excess = 0;
    fc_worst = 0;
    fc_on = 1;
  endtask

  task automatic fc_update();
    int window;
    int room;
    if (!fc_on) return;
    if (fc_limit - fc_received > s_free_now) begin
      fc_excess++;
      if (fc_limit - fc_received - s_free_now > fc_worst)
        fc_worst = fc_limit - fc_received - s_free_now;
    end
    window = int'(cfg.credit_window);
    room = int'(bufstat.avail_cells) < window ? int'(bufstat.avail_cells) : window;
    promised = fc_limit - fc_lag[PROMISE_LAG_CYCLES-1];
    if (promised < 0) promised = 0;
    for (int i = PROMISE_LAG_CYCLES - 1; i > 0; i--) fc_lag[i] = fc_lag[i-1];
    fc_lag[0] = fc_received;
    if (fc_received + room > fc_limit) fc_limit = fc_received + room;
    if (pkt.hdr_valid === 1'b1) fc_received += cells_for(int'(pkt.hdr.len));
  endtask

  // FAULT INJECTION
  // Copies are flipped through the CAM's storage at the start of a cycle, so the model sees the
  // fault in the same cycle as the port.
  bit flip_now = 0;
  int flip_entry = 0;
  int flip_mask = 1;  // copies to flip
  int flip_bit = 4;
  int promised = 0;
  bit fault_now = 0;
  bit fault_forced = 0;
  bit buf_event_now = 0;  // the buffer reports an event in every cycle
  bit buf_event_forced = 0;
  err_event_t buf_event;
  int buf_event_cycles = 0;

  // The CAM writes its copies in always_ff, so a flip is forced and released at once. The
  // copies then keep the flipped value until the CAM writes them again.
  typedef logic [$bits(prefix_t):0] copy_word_t;  // parity above the prefix
  copy_word_t [1:0][NSAQ-1:0] dut_copies;
  copy_word_t [1:0][NSAQ-1:0] unit_copies;

  task automatic flip_copies();
    dut_copies = dut.u_cam.copy_q;
    for (int c = 0; c < 2; c++) begin
      if (flip_mask[c]) dut_copies[c][flip_entry][flip_bit] = ~dut_copies[c][flip_entry][flip_bit];
    end
    force dut.u_cam.copy_q = dut_copies;
    release dut.u_cam.copy_q;
    if (flip_mask == 3) begin
      if (m_valid[flip_entry]) begin
        m_lost[flip_entry] = 1;
        expected_lost_events++;
      end
    end else if (m_valid[flip_entry]) begin
      expected_parity_errors++;
    end
    flip_now = 0;
  endtask

  // The buffer drops every packet. Granted packets still send their header and end bad.
  task automatic model_flush();
    expected_walk_drops += model_packets();
    expected_flush_events++;
    for (int q = 0; q < NIQ; q++) begin
      queues[q].delete();
      m_deq[q] = m_enq[q];
    end
    foreach (transfers[i]) transfers[i].nulled = 1;
    discard_wait.delete();
    for (int q = 0; q < NIQ; q++) unreleased[q] = 0;
    model_used = 0;
    flushes++;
  endtask

  // One process runs every cycle, and the tests wait for it to finish, so the cycle's work is
  // compiled once.
  event cycle_done;
  bit   stepping = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (stepping) begin
        #1;
        cycle_body();
        ->cycle_done;
      end
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Stops new traffic and waits until every packet has left or been dropped. Internal Xoffs are
  // lifted, so every isolation entry must then be released.
  task automatic drain(input string phase);
    int waited;
    bit saved_rx;
    current_phase = phase;
    saved_rx = rx_enable;
    rx_enable = 0;
    draining = 1;
    waited = 0;
    while ((rx_state != RX_IDLE || transfers.size() > 0 || discard_wait.size() > 0
            || grants != dones + grant_discards || model_packets() > 0 || model_entries() > 0
            || unreleased_cells() > 0) && waited < DRAIN_CYCLES) begin
      step();
      waited++;
    end
    run(8);
    draining = 0;
    check(waited < DRAIN_CYCLES && !expect_close, $sformatf(
          "%s drained within %0d cycles", phase, DRAIN_CYCLES));
    check(model_entries() == 0 && stat.in_saq_valid === '0, $sformatf(
          "%s: every SAQ released after the drain", phase));
    check(
        int'(bufstat.avail_cells) == IN_CELLS - model_used, $sformatf(
        "%s: avail %0d after drain, expected %0d", phase, bufstat.avail_cells, IN_CELLS - model_used
        ));
    check(refusals.size() == 0, $sformatf("%s: %0d refusals not reported", phase, refusals.size()));
    rx_enable = saved_rx;
  endtask

  function automatic int model_entries();
    int n;
    n = 0;
    for (int k = 0; k < NSAQ; k++) n += int'(m_valid[k]);
    return n;
  endfunction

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
    // the reset state reaches the unit a cycle after it is asked for
    run(1);
    if (header_after) begin
      force_header = 1;
      force_header_len = $urandom_range(1, MAX_PLEN);
    end
  endtask

  // A refusal in the cycle before a port reset is still in the error register when the reset
  // clears it.
  task automatic reset_model();
    expected_walk_drops += model_packets();
    if (refused_now) begin
      void'(refusals.pop_back());
      refused_allocs--;
      refused_now = 0;
    end
    if (in_packet) begin
      expect_close = 1;
      close_port   = transfers[0].out;
    end
    in_packet = 0;
    back_to_back_due = 0;
    transfers.delete();
    discard_wait.delete();
    for (int q = 0; q < NIQ; q++) begin
      queues[q].delete();
      unreleased[q] = 0;
    end
    model_used = 0;
    writing_active = 0;
    rx_state = RX_IDLE;

    // Requests in flight go too. The allocator checks a picked head again before it requests
    // and withdraws a held grant while the input is in reset, so none survives the reset.
    rq_q.delete();
    rq_due.delete();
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

  // ISOLATION TEST HELPERS
  function automatic route_t turns(input int t0, input int t1, input int t2);
    return route_t'(t0) | (route_t'(t1) << TURN_W) | (route_t'(t2) << (2 * TURN_W));
  endfunction

  // Sends one packet now, whatever the credit, and waits for its trailer.
  task automatic send(input route_t route, input int len, input bit bad = 0);
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    force_header = 1;
    force_header_len = len;
    force_route_valid = 1;
    force_route = route;
    force_bad = bad;
    step();
    while (rx_state != RX_IDLE) step();
  endtask

  // Internal XOFF from this port's own output, returning after the cycle that writes the entry.
  task automatic alloc_now(input prefix_t prefix);
    notify_now(prefix, 0, port_t'(PORT));
    step();
  endtask

  task automatic notify_now(input prefix_t prefix, input bit xon, input port_t sender);
    notify_pending = 1;
    notify_next_prefix = prefix;
    notify_next_xon = xon;
    notify_next_sender = sender;
    step();
  endtask

  function automatic int entry_of(input prefix_t prefix);
    for (int k = 0; k < NSAQ; k++) if (m_valid[k] && m_prefix[k] == prefix) return k;
    return -1;
  endfunction

  // Starts an isolation phase from a flushed port with the default thresholds.
  task automatic iso_start(input string phase);
    drain(phase);
    iso_checks = 0;
    port_reset(4, 0);
    rx_enable = 0;
    grant_enable = 0;
    grant_mask = '1;
    grant_prefer_high = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    while (int'(bufstat.avail_cells) < IN_CELLS) step();
    cfg_iso_en = 1'b1;
    cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
    cfg_xon_cells = cell_cnt_t'(DEF_XON_CELLS);
    cfg_refresh_cycles = 16'(DEF_REFRESH_CYCLES);
    iso_checks = 1;
    ack_percent = 100;
    run(4);
  endtask

  task automatic iso_end(input string phase);
    grant_enable = 1;
    grant_mask = '1;
    grant_prefer_high = 0;
    grant_percent = 50;
    drain(phase);
    iso_checks = 0;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    ack_percent = 70;
  endtask

  // DIRECTED: ALLOCATION
  task automatic alloc_test();
    prefix_t own;
    int refused_before;
    iso_start("before allocation");

    // detection on DQ[1] at 16 cells, blocked behind the packets already in DQ[1]
    for (int n = 0; n < 4; n++) send(turns(1, 2, 0), 16);
    run(3);
    check(entry_of(make_prefix(1, turns(1, 0, 0))) >= 0 && stat.in_saq_valid != '0,
          "detection allocates prefix 1/1");
    check(m_blocked[entry_of(make_prefix(1, turns(1, 0, 0)))], "new entry waits for DQ[1]");
    send(turns(1, 4, 0), 4);
    check(queues[IQ_SAQ_BASE+entry_of(make_prefix(1, turns(1, 0, 0)))].size() == 1,
          "next packet to output 1 lands in the SAQ");

    // internal XOFF naming another input is ignored, this input's allocates in Xoff
    own = make_prefix(2, turns(5, 2, 0));
    notify_now(own, 0, port_t'((PORT + 1) % NPORT));
    run(2);
    check(entry_of(own) < 0, "internal XOFF of another sender allocates nothing");
    notify_now(own, 0, port_t'(PORT));
    run(2);
    check(entry_of(own) >= 0 && m_xoff[entry_of(own)], "own internal XOFF allocates in Xoff");
    notify_now(make_prefix(3, turns(5, 2, 1)), 1, port_t'(PORT));
    run(2);
    check(model_entries() == 2, "XON without an entry is ignored");

    // full CAM
    notify_now(make_prefix(2, turns(5, 4, 0)), 0, port_t'(PORT));
    notify_now(make_prefix(2, turns(6, 4, 0)), 0, port_t'(PORT));
    run(2);
    check(model_entries() == NSAQ, "four entries in use");
    refused_before = seen_refusals;
    notify_now(make_prefix(2, turns(7, 4, 0)), 0, port_t'(PORT));
    run(4);
    check(seen_refusals == refused_before + 1,
          "allocation with a full CAM is refused and reported");
    iso_end("allocation");

    // no reserve: DQ[2] holds 192 cells and 32 are promised, so fewer than 40 are left
    iso_start("before reserve");
    cfg_xoff_cells = 9'd300;
    promised = 32;
    for (int n = 0; n < 24; n++) send(turns(2, 0, 0), 32);
    run(2);
    check(int'(bufstat.avail_cells) < SAQ_BOUND_CELLS + promised, "buffer nearly full");
    refused_before = seen_refusals;
    notify_now(make_prefix(2, turns(2, 1, 0)), 0, port_t'(PORT));
    cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
    send(turns(2, 0, 0), 1);
    run(6);
    check(model_entries() == 0 && seen_refusals == refused_before + 2,
          "internal XOFF and detection refused without the reserve");
    promised = 0;
    iso_end("reserve");

    // isolation disabled
    iso_start("before disabled");
    cfg_iso_en = 1'b0;
    notify_now(make_prefix(2, turns(2, 1, 0)), 0, port_t'(PORT));
    for (int n = 0; n < 6; n++) send(turns(3, 0, 0), 16);
    run(4);
    check(model_entries() == 0 && stat.in_saq_valid === '0, "no allocation without ISO_EN");
    iso_end("disabled");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: MARKERS
  // A nested entry must not overtake older packets of its flow that wait in the parent's own
  // parent. With broken set, the nested entry is forced to start unblocked, as an empty parent
  // alone would allow.
  task automatic marker_test(input bit broken);
    prefix_t outer;
    prefix_t inner;
    route_t flow;
    int reorders_before;
    iso_start(broken ? "before marker fault" : "before marker");
    flow = turns(5, 2, 1);
    outer = make_prefix(1, flow);
    inner = make_prefix(2, flow);
    reorders_before = reorders;
    order_fault_expected = broken;

    // older packets of the flow fill DQ[5] and allocate the outer entry behind them
    for (int n = 0; n < 4; n++) send(flow, 16);
    run(3);
    check(entry_of(outer) >= 0 && m_blocked[entry_of(outer)], "outer entry blocked behind DQ[5]");

    // the inner entry gets an empty but blocked parent
    if (broken) begin
      quiet = 1;
      force dut.u_iso.u_marker.parent_idle = 1'b1;
    end
    notify_now(inner, 0, port_t'(PORT));
    if (broken) begin
      step();
      release dut.u_iso.u_marker.parent_idle;
    end
    notify_now(inner, 1, port_t'(PORT));
    check(entry_of(inner) >= 0, "inner entry allocated");
    if (!broken) check(m_blocked[entry_of(inner)], "inner entry starts blocked");

    // newer packets of the flow go to the inner entry, and grants favour the SAQs
    for (int n = 0; n < 3; n++) send(flow, 4);
    grant_prefer_high = 1;
    grant_enable = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    run(20);
    $display("[%0d] marker case %s: %0d packets of the flow reordered", cycle,
             broken ? "with the nested entry forced unblocked" : "as designed",
             reorders - reorders_before);
    if (broken) begin
      check(reorders > reorders_before, "forced fault reorders the flow, so the test can see it");
      quiet = 0;
      order_fault_expected = 0;
      iso_checks = 0;
      port_reset(4, 0);
      run(300);
      flow_granted.delete();
    end else begin
      check(reorders == reorders_before, "nested entry keeps flow order");
    end
    iso_end(broken ? "marker fault" : "marker");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: UPSTREAM XOFF AND XON
  task automatic xoff_test();
    prefix_t entry;
    int k;
    int words_before;
    iso_start("before xoff");
    entry = make_prefix(2, turns(4, 1, 0));
    notify_now(entry, 0, port_t'(PORT));
    notify_now(entry, 1, port_t'(PORT));
    k = entry_of(entry);
    check(k >= 0 && !m_blocked[k], "entry ready for the Xoff test");

    // crossing IN_XOFF sends one XOFF at once
    words_before = xoff_words;
    for (int n = 0; n < 4; n++) send(turns(4, 1, 0), 16);
    run(2);
    check(m_link_xoff[k] && xoff_words == words_before + 1, "XOFF at 16 cells");

    // each accepted header resends it, at most once per 16 cycles
    words_before = xoff_words;
    for (int n = 0; n < 12; n++) send(turns(4, 1, 1), 1);
    run(20);
    $display("[%0d] xoff: 12 headers gave %0d XOFF resends", cycle, xoff_words - words_before);
    check(xoff_words > words_before && xoff_words - words_before <= 12,
          "header resends rate-limited");

    // refresh resends
    cfg_refresh_cycles = 16'd64;
    run(70);
    words_before = xoff_words;
    run(256);
    check(xoff_words - words_before == 4, $sformatf(
          "four refresh XOFFs in 256 cycles, saw %0d", xoff_words - words_before));

    // draining to IN_XON sends XON, and the entry is released after it
    words_before  = xon_words;
    grant_enable  = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    run(10);
    check(xon_words == words_before + 1 && model_entries() == 0, "XON then release");
    iso_end("xoff");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: RELEASE MEETS A LOOKUP OR AN XOFF
  task automatic release_test();
    prefix_t entry;
    int k;
    iso_start("before release");
    entry = make_prefix(2, turns(6, 2, 0));

    // an XON makes the entry free to go in the next cycle, where a header hits it
    alloc_now(entry);
    k = entry_of(entry);
    run(4);
    notify_now(entry, 1, port_t'(PORT));
    force_header = 1;
    force_header_len = 4;
    force_route_valid = 1;
    force_route = turns(6, 2, 3);
    step();
    run(2);
    check(k >= 0 && m_valid[k] && stat.in_saq_valid[k] === 1'b1, "lookup hit keeps the entry");
    grant_enable  = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    run(4);
    check(model_entries() == 0, "released once empty");

    // the header arrives with the XON, so it is in lookup stage 2 when the entry could go
    alloc_now(entry);
    k = entry_of(entry);
    run(4);
    force_header = 1;
    force_header_len = 4;
    force_route_valid = 1;
    force_route = turns(6, 2, 5);
    notify_now(entry, 1, port_t'(PORT));
    run(2);
    check(k >= 0 && m_valid[k] && queues[IQ_SAQ_BASE+k].size() == 1,
          "header in stage 2 keeps the entry and lands in it");
    grant_enable  = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    run(4);
    check(model_entries() == 0, "released once empty after the stage 2 hit");

    // the same with an internal XOFF in the release cycle
    alloc_now(entry);
    k = entry_of(entry);
    run(4);
    notify_now(entry, 1, port_t'(PORT));
    notify_now(entry, 0, port_t'((PORT + 2) % NPORT));
    run(2);
    check(k >= 0 && m_valid[k] && m_xoff[k], "XOFF in the release cycle keeps the entry");

    // an output reset lifts the Xoff of its entries
    want_other_rst[6] = 1'b1;
    run(2);
    want_other_rst[6] = 1'b0;
    run(3);
    check(model_entries() == 0 && stat.in_saq_valid === '0, "output reset lifts Xoff, entry freed");
    iso_end("release");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: BOUND
  // A stalled SAQ holds 7 cells, an 8-cell packet with a bad CRC-32 stays queued, 15 one-cell
  // packets and a 30-word packet follow, then the upstream replays all of them.
  task automatic bound_test();
    prefix_t entry;
    route_t flow;
    int k;
    int busy_before;
    iso_start("before bound");
    flow  = turns(6, 3, 0);
    entry = make_prefix(2, flow);
    alloc_now(entry);
    k = entry_of(entry);
    check(k >= 0, "stalled entry allocated");
    max_saq_cells = 0;
    send(flow, 28);
    send(flow, 32, 1);
    for (int n = 0; n < 15; n++) send(flow, 4);
    send(flow, 30);
    check(s_saq_cells[k] == 38, $sformatf("SAQ holds %0d cells before the replay", s_saq_cells[k]));
    busy_before = busy_refusals;
    send(flow, 32);
    check(busy_refusals == busy_before + 1, "replayed 8-cell packet refused busy");
    for (int n = 0; n < 15; n++) send(flow, 4);
    send(flow, 30);
    $display("[%0d] bound: %0d busy refusals, largest SAQ %0d cells", cycle,
             busy_refusals - busy_before, max_saq_cells);
    check(max_saq_cells == SAQ_BOUND_CELLS && busy_refusals - busy_before == 15,
          "SAQ filled to its bound and never past it");

    // lifted, drained, and the replay is then taken
    notify_now(entry, 1, port_t'(PORT));
    grant_enable  = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    notify_now(entry, 0, port_t'(PORT));
    busy_before = busy_refusals;
    send(flow, 32);
    check(busy_refusals == busy_before, "replay accepted after the drain");
    iso_end("bound");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: RESERVE ACCOUNTING
  task automatic credit_reserve_test();
    prefix_t entry;
    int avail_before;
    iso_start("before reserve accounting");
    check(int'(bufstat.avail_cells) == IN_CELLS, "empty buffer");
    entry = make_prefix(2, turns(7, 1, 0));
    notify_now(entry, 0, port_t'(PORT));
    run(1);
    check(int'(bufstat.avail_cells) == IN_CELLS - SAQ_BOUND_CELLS, "allocation takes 40 cells");
    avail_before = int'(bufstat.avail_cells);
    send(turns(7, 1, 2), 16);
    run(1);
    check(int'(bufstat.avail_cells) == avail_before, "packet in a SAQ returns its credits at once");
    send(turns(7, 2, 2), 16);
    run(1);
    check(int'(bufstat.avail_cells) == avail_before - 4, "packet in a DQ holds its credits");
    notify_now(entry, 1, port_t'(PORT));
    iso_end("reserve accounting");
    check(int'(bufstat.avail_cells) == IN_CELLS, "reserve returned on release");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: PROMISED CELLS AROUND A SAQ FREE
  // A SAQ holds two one-cell packets and the rest of its reserve, and DQ 2 fills the buffer
  // to one cell that is neither committed nor reserved, so flow control promises exactly that
  // cell. The SAQ's first packet is granted and freed while a one-cell header spends the
  // promise, at a different offset from the grant in each round.
  task automatic promised_room_test();
    prefix_t entry;
    int k;
    int grants_before;
    int accepted_before;
    int credit_before;
    int expected_before;
    int promise;
    int refused_rounds;
    refused_rounds = 0;
    for (int offset = 0; offset < 10; offset++) begin
      iso_start($sformatf("before promised room, offset %0d", offset));
      cfg_xoff_cells = 9'd300;
      ready_percent = 100;
      entry = make_prefix(2, turns(6, 3, 0));
      alloc_now(entry);
      notify_now(entry, 1, port_t'(PORT));
      k = entry_of(entry);
      send(turns(6, 3, 1), CELL_WORDS);
      send(turns(6, 3, 2), CELL_WORDS);
      for (int n = 0; n < 26; n++) send(turns(2, 0, 0), MAX_PLEN);
      send(turns(2, 0, 0), 7 * CELL_WORDS);
      run(4);
      check(k >= 0 && queues[IQ_SAQ_BASE+k].size() == 2 && int'(bufstat.avail_cells) == 1,
            $sformatf("SAQ with two packets and one cell left, avail %0d", bufstat.avail_cells));
      fc_start();
      run(8);
      fc_excess = 0;

      // grant the SAQ's first packet alone
      while (rx_state != RX_IDLE || rx_gap > 0) step();
      grants_before = grants;
      grant_mask = '0;
      grant_mask[IQ_SAQ_BASE+k] = 1'b1;
      grant_percent = 100;
      grant_enable = 1;
      while (grants == grants_before) step();
      grant_enable = 0;

      run(offset);
      promise = fc_limit - fc_received;
      accepted_before = accepted;
      credit_before = seen_credit_errors;
      expected_before = expected_credit_errors;
      header_next(turns(2, 0, 0), CELL_WORDS);
      step();
      while (rx_state == RX_RESP) step();
      run(12);
      if (accepted == accepted_before) refused_rounds++;
      $display("[%0d] promised room, offset %0d: %0d promised, %0d accepted, %0d credit events",
               cycle, offset, promise, accepted - accepted_before, seen_credit_errors - credit_before);
      check(promise == 1 && accepted == accepted_before + 1, $sformatf(
            "offset %0d: a header within the credit limit (%0d cells promised) is accepted", offset,
            promise));
      check(seen_credit_errors == credit_before && expected_credit_errors == expected_before,
            $sformatf("offset %0d: no CREDIT event", offset));
      check(fc_excess == 0, $sformatf(
            "offset %0d: %0d cycles with up to %0d promised cells that are not free", offset,
            fc_excess, fc_worst));
      fc_on = 0;
      promised = 0;
      ready_percent = 70;
      cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
      iso_end($sformatf("promised room, offset %0d", offset));
    end
    $display("[%0d] promised room: %0d of 10 rounds refused", cycle, refused_rounds);
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: CAM COPY REPAIRED
  // One copy of an entry in use is flipped, then the other. Each is repaired from its twin,
  // reported once, and no header is refused.
  task automatic repair_test();
    prefix_t entry;
    int k;
    int busy_before;
    int events_before;
    iso_start("before repair");
    entry = make_prefix(2, turns(7, 7, 0));
    alloc_now(entry);
    k = entry_of(entry);
    check(k >= 0, "entry for the repair test");
    busy_before = busy_refusals;
    events_before = expected_parity_errors;
    iso_traffic = 1;
    rx_enable = 1;
    grant_enable = 1;
    flip_entry = k;
    for (int c = 0; c < 2; c++) begin
      run(50);
      flip_mask = 1 << c;
      flip_bit  = $urandom_range(0, $bits(prefix_t));
      flip_now  = 1;
      step();
      run(5);
      check(dut.u_cam.copy_q[c][k] === dut.u_cam.copy_q[1-c][k], "flipped copy rewritten");
    end
    for (int n = 0; n < 4; n++) send(turns(7, 7, 3), 8);
    run(50);
    iso_traffic = 0;
    rx_enable   = 0;
    while (rx_state != RX_IDLE) step();
    run(10);
    check(busy_refusals == busy_before && m_valid[k] && !m_lost[k],
          "repaired entry refuses nothing and stays");
    check(
        seen_parity_errors == expected_parity_errors && expected_parity_errors == events_before + 2,
        $sformatf(
        "one CAM_PARITY per repair, %0d seen, %0d expected",
        seen_parity_errors,
        expected_parity_errors
        ));
    begin
      int sent;
      sent = 0;
      foreach (queues[IQ_SAQ_BASE+k][i]) begin
        sent += int'(queues[IQ_SAQ_BASE+k][i].route_in == turns(7, 7, 3));
      end
      check(sent == 4, "packets still classified into the repaired entry");
    end
    notify_now(entry, 1, port_t'(PORT));
    iso_end("repair");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: CAM ENTRY LOST
  // Both copies of an entry in internal and link Xoff are flipped. The entry stops matching
  // and leaves Xoff, headers are refused busy while its SAQ drains, its XON goes out, and it
  // is freed. The flow keeps its order throughout.
  task automatic lost_test();
    prefix_t entry;
    route_t flow;
    int k;
    int busy_before;
    int xon_before;
    int lost_before;
    iso_start("before lost entry");
    flow  = turns(1, 6, 2);
    entry = make_prefix(2, flow);
    alloc_now(entry);
    k = entry_of(entry);
    check(k >= 0 && m_xoff[k], "entry in Xoff for the lost test");
    for (int n = 0; n < 5; n++) send(flow, 16);
    run(4);
    check(m_link_xoff[k], "entry in link Xoff before the fault");
    send(turns(1, 2, 0), 4);

    lost_before = expected_lost_events;
    busy_before = busy_refusals;
    xon_before = xon_words;
    flip_entry = k;
    flip_mask = 3;
    flip_bit = $urandom_range(0, $bits(prefix_t));
    flip_now = 1;
    step();
    check(expected_lost_events == lost_before + 1 && !m_xoff[k], "lost entry leaves Xoff");

    // headers are refused until the SAQ has drained
    rx_enable   = 1;
    iso_traffic = 1;
    run(60);
    check(busy_refusals > busy_before, "headers refused while the entry is lost");
    grant_enable  = 1;
    grant_percent = 100;
    while (m_valid[k] && cycle < 200000) step();
    check(!m_valid[k] && xon_words > xon_before, "lost entry drained, sent its XON and was freed");
    busy_before = busy_refusals;
    run(200);
    check(busy_refusals == busy_before, "headers taken again after the free");
    check(seen_lost_events == expected_lost_events, $sformatf(
          "CAM_LOST reported once, %0d seen %0d expected", seen_lost_events, expected_lost_events));
    iso_traffic = 0;
    iso_end("lost entry");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: ENTRY LOST UNDER THE LOOKUP
  // Both copies of an entry that holds one packet are flipped, once in the commit cycle of a
  // matching header and once, on a new entry, in its first lookup cycle. The first header is
  // taken into the lost entry's SAQ and leaves with it in order. The second is refused busy.
  task automatic lost_commit_test();
    route_t flow;
    prefix_t entry;
    int k;
    int reorders_before;
    int saq_before;
    int lost_before;
    int drained;
    iso_start("before lost commit");
    flow = turns(2, 5, 1);
    entry = make_prefix(2, flow);
    reorders_before = reorders;

    for (int in_commit = 1; in_commit >= 0; in_commit--) begin
      string name;
      name = in_commit ? "loss in the commit cycle" : "loss in the first lookup cycle";
      alloc_now(entry);
      k = entry_of(entry);
      check(k >= 0, $sformatf("%s: entry allocated", name));
      if (k < 0) break;
      send(flow, 4);
      run(2);
      check(queues[IQ_SAQ_BASE+k].size() == 1, $sformatf("%s: one packet in the SAQ", name));
      saq_before = saq_delivered;
      lost_before = expected_lost_events;
      flip_entry = k;
      flip_mask = 3;
      flip_bit = $urandom_range(0, $bits(prefix_t));

      header_now(flow, 4);
      if (!in_commit) flip_now = 1;
      step();
      check(pkt.hdr_valid === 1'b1 && obs.in_lost[k] === !in_commit, $sformatf(
            "%s: header in its first lookup cycle, lost flag %b", name, obs.in_lost[k]));
      if (in_commit) flip_now = 1;
      step();
      check(expected_lost_events == lost_before + 1 && obs.in_lost[k] === 1'b1, $sformatf(
            "%s: entry lost by the commit cycle", name));
      if (in_commit) begin
        check(
            pkt.hdr_accept === 1'b1 && pkt.hdr_busy === 1'b0 && obs.in_commit === 1'b1
                  && obs.in_commit_q === iq_t'(IQ_SAQ_BASE + k),
            $sformatf(
            "%s: header committed to the lost entry's SAQ (queue %0d, accept %b)",
            name,
            obs.in_commit_q,
            pkt.hdr_accept
            ));
      end else begin
        check(pkt.hdr_accept === 1'b0 && pkt.hdr_busy === 1'b1 && obs.in_commit === 1'b0, $sformatf(
              "%s: header refused busy (accept %b, busy %b)", name, pkt.hdr_accept, pkt.hdr_busy));
      end
      while (rx_state != RX_IDLE) step();

      grant_enable  = 1;
      grant_percent = 100;
      while ((m_valid[k] || transfers.size() > 0) && cycle < 200000) step();
      grant_enable = 0;
      step();
      drained = saq_delivered - saq_before;
      check(!m_valid[k] && stat.in_saq_valid[k] === 1'b0 && drained == 1 + in_commit, $sformatf(
            "%s: SAQ drained with %0d packets and freed", name, drained));
      send(flow, 4);
      run(2);
      check(queues[flow[TURN_W-1:0]].size() == 1, $sformatf(
            "%s: next header of the flow taken into its DQ after the free", name));
      grant_enable = 1;
      while (model_packets() > 0 || transfers.size() > 0) step();
      grant_enable = 0;
    end
    check(reorders == reorders_before, "lost commit: flow order kept");
    check(seen_lost_events == expected_lost_events, $sformatf(
          "lost commit: CAM_LOST reported once per loss, %0d seen %0d expected",
          seen_lost_events,
          expected_lost_events
          ));
    iso_end("lost commit");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: PORT MODEL CASES
  // Each case is a counterexample of the port protocol model with one rule turned off.
  // Starts a header of the given route in stage 1 in the next step.
  task automatic header_now(input route_t route, input int len);
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    force_header = 1;
    force_header_len = len;
    force_route_valid = 1;
    force_route = route;
  endtask

  task automatic model_case_tests();
    route_t flow;
    prefix_t entry;
    int k;
    int reorders_before;
    int commit_at;
    iso_start("before model cases");
    flow = turns(4, 6, 0);
    entry = make_prefix(2, flow);

    // entry written between the stages: A is committed to the new entry, B behind it
    reorders_before = reorders;
    notify_now(entry, 0, port_t'(PORT));
    header_now(flow, 4);
    step();
    k = entry_of(entry);
    step();
    check(k >= 0 && obs.in_commit === 1'b1 && obs.in_commit_q === iq_t'(IQ_SAQ_BASE + k),
          "model case new entry: A committed to the entry made in its first stage");
    notify_now(entry, 1, port_t'(PORT));
    run(1);
    header_now(flow, 4);
    step();
    run(3);
    check(k >= 0 && queues[IQ_SAQ_BASE+k].size() == 2, "model case new entry: B behind A");
    grant_enable  = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    run(6);
    check(reorders == reorders_before && model_entries() == 0, "model case new entry: order kept");

    // entry written in the commit cycle: A in DQ[4], the entry blocked behind it
    header_now(flow, 4);
    commit_at = cycle + 2;
    notify_now(entry, 0, port_t'(PORT));
    step();
    k = entry_of(entry);
    check(k >= 0 && queues[4].size() == 1, "model case commit cycle: A in the old queue");
    step();
    check(k >= 0 && obs.in_blocked[k] === 1'b1, "model case commit cycle: entry shown blocked");
    notify_now(entry, 1, port_t'(PORT));
    header_now(flow, 4);
    step();
    run(3);
    grant_enable = 1;
    grant_prefer_high = 1;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    grant_prefer_high = 0;
    run(6);
    check(reorders == reorders_before && model_entries() == 0,
          "model case commit cycle: A leaves before B");

    // release against a header in stage 1
    alloc_now(entry);
    k = entry_of(entry);
    notify_now(entry, 1, port_t'(PORT));
    header_now(flow, 4);
    step();
    check(k >= 0 && m_valid[k] && stat.in_saq_valid[k] === 1'b1,
          "model case stage 1: entry kept in the header's first cycle");
    step();
    check(k >= 0 && m_valid[k] && queues[IQ_SAQ_BASE+k].size() == 1,
          "model case stage 1: header committed to the kept entry");
    grant_enable = 1;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    run(6);
    check(model_entries() == 0, "model case stage 1: released after the packet left");

    // release against a header in stage 2
    alloc_now(entry);
    k = entry_of(entry);
    header_now(flow, 4);
    notify_now(entry, 1, port_t'(PORT));
    step();
    check(
        k >= 0 && m_valid[k] && queues[IQ_SAQ_BASE+k].size() == 1 && stat.in_saq_valid[k] === 1'b1,
        "model case stage 2: header committed, entry kept");
    grant_enable = 1;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    run(6);
    check(model_entries() == 0, "model case stage 2: released after the packet left");

    // owed XON at release: flow control held off, the SAQ emptied by a fenced grant
    notify_now(entry, 0, port_t'(PORT));
    notify_now(entry, 1, port_t'(PORT));
    k = entry_of(entry);
    for (int n = 0; n < 5; n++) send(flow, 16);
    run(4);
    check(k >= 0 && m_link_xoff[k], "model case XON: SAQ in link Xoff");
    ack_percent   = 0;
    want_fence[4] = 1'b1;
    grant_enable  = 1;
    while (model_packets() > 0 || transfers.size() > 0) step();
    run(20);
    want_fence[4] = 1'b0;
    grant_enable  = 0;
    check(k >= 0 && m_valid[k] && m_xon_owed[k] && stat.in_saq_valid[k] === 1'b1,
          "model case XON: empty SAQ kept while its XON is owed");
    ack_percent = 100;
    run(6);
    check(model_entries() == 0 && last_word_xoff.exists(longint'(entry)
          ) && !last_word_xoff[longint'(entry)], "model case XON: XON sent, then released");
    iso_end("model cases");
    cfg_iso_en = 1'b0;

    // timeout in the cycle of the pick, with the grant held, then granted and then refused
    drain("before model timeout case");
    rx_enable = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    cfg_hol_timeout = 16'd30;
    grant_percent = 100;
    pick_on_last = 1;
    for (int refuse = 0; refuse < 2; refuse++) begin
      int drops_before;
      int delivered_before;
      int timeouts_before;
      int resolved;
      hold_requests = 1;
      send(turns(5, 2, 0), 4);
      while (head_timer[5] != 30) step();
      grant_enable = 1;
      step();
      grant_enable = 0;
      check(rq_q.size() == 1 && dut.u_dequeue.u_head.expired[5] === 1'b1,
            "model case timeout: picked in the cycle the timeout expired");
      drops_before = drops;
      delivered_before = delivered;
      timeouts_before = timeouts;
      run(4);
      check(drops == drops_before, "model case timeout: kept while the request is in flight");
      refuse_next = refuse == 1;
      hold_requests = 0;
      resolved = cycle + 1;
      run(30);
      if (refuse == 0) begin
        check(
            drops == drops_before && delivered == delivered_before + 1
                && timeouts == timeouts_before,
            "model case timeout: grant transfers the head");
      end else begin
        check(drops == drops_before + 1 && timeouts == timeouts_before + 1,
              "model case timeout: refused head discarded once");
      end
    end
    pick_on_last = 0;
    cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);
    rx_enable = 1;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    drain("after model timeout case");
  endtask

  // DIRECTED: ALLOCATION MEETS THE TWO-STAGE LOOKUP
  // An entry allocated in the commit cycle of a matching header: the header goes to the old
  // queue and the tag counts it, so the entry starts blocked. An entry allocated in the header's
  // first stage: the header goes to the new entry.
  task automatic lookup_alloc_test();
    route_t flow;
    prefix_t entry;
    int k;
    int reorders_before;
    iso_start("before lookup allocation");
    flow = turns(3, 5, 1);
    entry = make_prefix(2, flow);
    reorders_before = reorders;

    // commit cycle: DQ[3] is empty before the header, which commits in the cycle that writes
    // the entry
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    force_header = 1;
    force_header_len = 4;
    force_route_valid = 1;
    force_route = flow;
    notify_now(entry, 0, port_t'(PORT));
    step();
    k = entry_of(entry);
    check(k >= 0 && queues[3].size() == 1, "header committed to DQ[3] as the allocation is made");
    check(k >= 0 && m_blocked[k], "entry allocated in the commit cycle starts blocked");
    run(1);
    check(k >= 0 && dut.u_iso.blocked[k] === 1'b1, "port shows the entry blocked");
    notify_now(entry, 1, port_t'(PORT));
    for (int n = 0; n < 3; n++) send(flow, 2);
    check(k >= 0 && queues[IQ_SAQ_BASE+k].size() == 3, "later packets of the flow go to the entry");
    grant_prefer_high = 1;
    grant_enable = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    grant_prefer_high = 0;
    check(reorders == reorders_before, "flow order kept across the allocation");
    run(6);
    check(model_entries() == 0, "entry released after the commit-cycle case");

    // first stage: a header in the cycle that writes the entry sees it through the bypass
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    notify_now(entry, 0, port_t'(PORT));
    force_header = 1;
    force_header_len = 4;
    force_route_valid = 1;
    force_route = flow;
    step();
    k = entry_of(entry);
    step();
    check(k >= 0 && queues[IQ_SAQ_BASE+k].size() == 1 && queues[3].size() == 0,
          "header in stage 1 during the allocation goes to the new entry");
    notify_now(entry, 1, port_t'(PORT));
    iso_end("lookup allocation");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: THE CYCLE AFTER A CAM WRITE
  // A header whose lookup starts in the cycle after its entry is written, a second request
  // for a prefix written in the cycle before, and a nested request whose parent is written in
  // the cycle before while a packet of the flow commits to that parent.
  task automatic write_after_test();
    route_t flow;
    prefix_t outer;
    prefix_t inner;
    int k;
    int outer_k;
    int inner_k;
    int refused_before;
    int reorders_before;

    iso_start("before writes read in the next cycle");
    flow = turns(4, 6, 2);
    outer = make_prefix(2, flow);
    inner = make_prefix(3, flow);

    // lookup stage 1 in the cycle after the write
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    notify_now(inner, 0, port_t'(PORT));
    step();
    k = entry_of(inner);
    check(k >= 0, "entry written before the header");
    force_header = 1;
    force_header_len = 4;
    force_route_valid = 1;
    force_route = flow;
    step();
    step();
    check(k >= 0 && queues[IQ_SAQ_BASE+k].size() == 1 && queues[4].size() == 0
              && shown_entry(inner) == k,
          "header looked up in the cycle after the write goes to the new entry");
    while (rx_state != RX_IDLE) step();
    notify_now(inner, 1, port_t'(PORT));
    iso_end("lookup after a write");

    // the same prefix requested again in the cycle after its write is dropped, not refused
    iso_start("before a repeated request");
    refused_before = seen_refusals;
    notify_now(outer, 0, port_t'(PORT));
    notify_now(outer, 0, port_t'(PORT));
    run(3);
    check(model_entries() == 1 && shown_count(outer) == 1 && seen_refusals == refused_before,
          "second request for a prefix written the cycle before makes no entry and no event");
    notify_now(outer, 1, port_t'(PORT));
    iso_end("repeated request");

    // nested request in the cycle after its parent's write, with a packet committed to the
    // parent in the nested entry's write cycle, so the nested entry waits for that packet
    iso_start("before a nested request");
    reorders_before = reorders;
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    notify_now(outer, 0, port_t'(PORT));
    force_header = 1;
    force_header_len = 6;
    force_route_valid = 1;
    force_route = flow;
    notify_now(inner, 0, port_t'(PORT));
    step();
    outer_k = entry_of(outer);
    inner_k = entry_of(inner);
    check(outer_k >= 0 && inner_k >= 0 && queues[IQ_SAQ_BASE+outer_k].size() == 1,
          "packet of the flow committed to the parent in the nested write cycle");
    check(inner_k >= 0 && m_blocked[inner_k], "nested entry starts blocked behind that packet");
    run(1);
    check(inner_k >= 0 && obs.in_blocked[inner_k] === 1'b1, "port shows the nested entry blocked");
    while (rx_state != RX_IDLE) step();
    send(flow, 2);
    send(flow, 2);
    check(inner_k >= 0 && queues[IQ_SAQ_BASE+inner_k].size() == 2,
          "later packets of the flow go to the nested entry");
    notify_now(outer, 1, port_t'(PORT));
    notify_now(inner, 1, port_t'(PORT));
    grant_prefer_high = 1;
    grant_enable = 1;
    grant_percent = 100;
    while (model_packets() > 0 || transfers.size() > 0) step();
    grant_enable = 0;
    grant_prefer_high = 0;
    check(reorders == reorders_before, "flow order kept across the nested write");
    iso_end("nested request");
    cfg_iso_en = 1'b0;
  endtask

  // ISOLATION STATE AS THE PORT SHOWS IT
  function automatic int shown_entry(input prefix_t prefix);
    for (int k = 0; k < NSAQ; k++) begin
      if (obs.in_valid[k] === 1'b1 && obs.in_prefix[k] === prefix) return k;
    end
    return -1;
  endfunction

  function automatic int shown_count(input prefix_t prefix);
    int n;
    n = 0;
    for (int k = 0; k < NSAQ; k++)
    n += int'(obs.in_valid[k] === 1'b1 && obs.in_prefix[k] === prefix);
    return n;
  endfunction

  // Sets up a header for the next cycle without waiting for it.
  task automatic header_next(input route_t route, input int len);
    while (rx_state != RX_IDLE || rx_gap > 0) step();
    force_header = 1;
    force_header_len = len;
    force_route_valid = 1;
    force_route = route;
  endtask

  // DIRECTED: ONE SPENDER OF THE FREE CELLS
  // Flow control promises what the port shows, up to a window of 255 cells. A SAQ release
  // returns 40 cells to a nearly full buffer, and an internal XOFF asks for a new entry some
  // cycles later. The new reserve and the raised limit must never take the same cells.
  task automatic spender_test();
    prefix_t held;
    prefix_t late;
    for (int offset = 0; offset < 6; offset++) begin
      iso_start($sformatf("before one spender, offset %0d", offset));
      cfg_xoff_cells = 9'd300;
      held = make_prefix(2, turns(6, 3, 0));
      late = make_prefix(2, turns(6, 4, 0));
      notify_now(held, 0, port_t'(PORT));
      run(3);
      for (int n = 0; n < 24; n++) send(turns(2, 0, 0), 32);
      run(4);
      check(entry_of(held) >= 0 && int'(bufstat.avail_cells) < SAQ_BOUND_CELLS,
            "buffer nearly full and the entry holds its reserve");
      cfg.credit_window = 8'd255;
      fc_start();
      run(8);
      fc_excess = 0;
      notify_now(held, 1, port_t'(PORT));
      run(offset);
      notify_now(late, 0, port_t'(PORT));
      run(12);
      $display(
          "[%0d] one spender, offset %0d: new entry %0d, promised beyond free in %0d cycles by up to %0d cells",
          cycle, offset, entry_of(late) >= 0, fc_excess, fc_worst);
      check(fc_excess == 0, $sformatf(
            "offset %0d: %0d cycles with up to %0d promised cells that are not free",
            offset,
            fc_excess,
            fc_worst
            ));
      fc_on = 0;
      promised = 0;
      cfg.credit_window = 8'(DEF_CREDIT_WINDOW);
      cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
      if (entry_of(late) >= 0) notify_now(late, 1, port_t'(PORT));
      iso_end($sformatf("one spender, offset %0d", offset));
    end
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: EVENTS MEETING AN ALLOCATION
  // Notifications in the cycle after an allocating XOFF act on the new entry, the next
  // allocation sees it, and packets of its flow keep their order whatever the header's cycle.
  task automatic alloc_events_test();
    prefix_t first;
    prefix_t second;
    route_t flow;
    int k;
    int refused_before;
    int reorders_before;
    iso_start("before events meeting an allocation");
    first  = make_prefix(2, turns(3, 5, 0));
    second = make_prefix(2, turns(3, 6, 0));

    // XON right behind the XOFF
    notify_now(first, 0, port_t'(PORT));
    notify_now(first, 1, port_t'(PORT));
    run(2);
    k = shown_entry(first);
    check(k < 0 || obs.in_xoff[k] === 1'b0,
          "XON in the cycle after the allocating XOFF leaves the new entry in Xon");
    run(20);
    check(shown_entry(first) < 0 && int'(bufstat.avail_cells) == IN_CELLS,
          "that entry is released and its reserve returned");

    // the same XOFF twice, then two prefixes back to back
    notify_now(first, 0, port_t'(PORT));
    notify_now(first, 0, port_t'(PORT));
    run(2);
    k = shown_entry(first);
    check(shown_count(first) == 1 && obs.in_xoff[k] === 1'b1,
          "an XOFF repeated in the next cycle allocates one entry, in Xoff");
    notify_now(first, 1, port_t'(PORT));
    run(20);
    notify_now(first, 0, port_t'(PORT));
    notify_now(second, 0, port_t'(PORT));
    run(2);
    check(shown_count(first) == 1 && shown_count(second) == 1,
          "XOFFs for two prefixes in consecutive cycles take two entries");
    notify_now(first, 1, port_t'(PORT));
    notify_now(second, 1, port_t'(PORT));
    run(20);
    check(model_entries() == 0 && stat.in_saq_valid === '0, "both entries released");

    // room for one reserve only: 72 cells free, nothing promised
    cfg_xoff_cells = 9'd300;
    for (int n = 0; n < 23; n++) send(turns(2, 0, 0), 32);
    run(4);
    check(int'(bufstat.avail_cells) == SAQ_BOUND_CELLS + 32, "72 cells free");
    refused_before = seen_refusals;
    notify_now(first, 0, port_t'(PORT));
    notify_now(second, 0, port_t'(PORT));
    run(4);
    check(shown_count(first) == 1 && shown_count(second
          ) == 0 && seen_refusals == refused_before + 1,
          "the second of two allocations in consecutive cycles finds the reserve taken");
    cfg_xoff_cells = cell_cnt_t'(DEF_XOFF_CELLS);
    notify_now(first, 1, port_t'(PORT));
    iso_end("events meeting an allocation");

    // a header of the flow in each cycle around the allocation
    flow = turns(4, 1, 0);
    for (int offset = -1; offset <= 2; offset++) begin
      iso_start($sformatf("before header at offset %0d", offset));
      reorders_before = reorders;
      for (int n = 0; n < 2; n++) send(flow, 8);
      while (rx_state != RX_IDLE || rx_gap > 0) step();
      if (offset < 0) begin
        header_next(flow, 4);
        step();
        notify_now(make_prefix(2, flow), 0, port_t'(PORT));
      end else begin
        notify_pending = 1;
        notify_next_prefix = make_prefix(2, flow);
        notify_next_xon = 0;
        notify_next_sender = port_t'(PORT);
        for (int c = 0; c < offset; c++) step();
        header_next(flow, 4);
        step();
      end
      for (int n = 0; n < 3; n++) send(flow, 2);
      notify_now(make_prefix(2, flow), 1, port_t'(PORT));
      grant_prefer_high = 1;
      grant_enable = 1;
      grant_percent = 100;
      while (model_packets() > 0 || transfers.size() > 0) step();
      grant_enable = 0;
      grant_prefer_high = 0;
      check(reorders == reorders_before, $sformatf(
            "header %0d cycles after the allocating XOFF: flow order kept", offset));
      iso_end($sformatf("header at offset %0d", offset));
    end
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: GRANT RATE FROM ONE QUEUE
  // A backlog of one-word packets in one DQ, drained by an allocator that grants one cycle
  // after it picks, into a crossbar that is always ready.
  real one_queue_rate = 0.0;

  task automatic rate_test();
    int first;
    int last;
    int count;
    drain("before rate");
    rx_enable     = 0;
    grant_enable  = 0;
    abort_percent = 0;
    bad_percent   = 0;
    word_percent  = 100;
    for (int n = 0; n < 48; n++) send(turns(6, n % 8, 0), 1);
    while (rx_state != RX_IDLE) step();
    run(10);
    ready_percent = 100;
    grant_latency_min = 1;
    grant_latency_max = 1;
    grant_percent = 100;
    grant_mask = '0;
    grant_mask[6] = 1'b1;
    grant_enable = 1;
    first = -1;
    last = -1;
    count = 0;
    while (queues[6].size() > 0 && cycle < 1000000) begin
      step();
      if (req.grant_valid === 1'b1) begin
        if (first < 0) first = cycle;
        last = cycle;
        count++;
      end
    end
    one_queue_rate = real'(count - 1) / real'(last - first);
    $display("[%0d] rate: %0d grants from one queue in %0d cycles, %0.3f per cycle", cycle, count,
             last - first + 1, one_queue_rate);
    check(count == 48 && one_queue_rate >= RATE_TARGET, $sformatf(
          "one queue sustains %0.3f grants per cycle, target %0.3f", one_queue_rate, RATE_TARGET));
    grant_mask = '1;
    grant_latency_min = 1;
    grant_latency_max = 3;
    grant_percent = 50;
    ready_percent = 70;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    rx_enable = 1;
    drain("after rate");
  endtask

  // DIRECTED: HEAD-OF-QUEUE TIMEOUT
  // Sends one packet to DQ[o] and lets the allocator pick it at once.
  task automatic hol_one(input int o, input int len);
    send(turns(o, 1, 0), len);
    while (queues[o].size() == 0 || req.head_valid[o] !== 1'b1) step();
  endtask

  task automatic hol_test();
    int drops_before;
    int delivered_before;
    int timeouts_before;
    int resolved;
    drain("before timeout");
    rx_enable = 0;
    grant_enable = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    ready_percent = 100;
    grant_percent = 100;
    cfg_hol_timeout = 16'd40;

    // a head with nothing granting it times out and goes
    timeouts_before = timeouts;
    hol_one(2, 4);
    run(60);
    check(timeouts == timeouts_before + 1 && queues[2].size() == 0, "idle head timed out");

    // timeout while a request is in flight, then the request is refused: the discard waits
    hold_requests = 1;
    grant_enable  = 1;
    hol_one(2, 4);
    run(3);
    grant_enable = 0;
    check(rq_q.size() == 1, "request in flight");
    drops_before = drops;
    run(80);
    check(drops == drops_before && queues[2].size() == 1 && req.head_eligible[2] === 1'b0,
          "timed-out head with a request in flight is withdrawn and kept");
    refuse_next = 1;
    hold_requests = 0;
    resolved = cycle + 1;
    while (drops == drops_before && cycle < resolved + 20) step();
    check(drops == drops_before + 1 && cycle >= resolved + 1, $sformatf(
          "head dropped %0d cycles after the refusal", cycle - resolved));

    // timeout while a request is in flight, then the request is granted: the grant wins
    hold_requests = 1;
    grant_enable  = 1;
    hol_one(2, 4);
    run(3);
    grant_enable = 0;
    drops_before = drops;
    delivered_before = delivered;
    run(80);
    hold_requests = 0;
    run(20);
    check(drops == drops_before && delivered == delivered_before + 1,
          "late grant of a timed-out head transfers it");

    // grant and timeout in one cycle: the grant wins
    grant_latency_min = 40;
    grant_latency_max = 40;
    grant_enable = 1;
    drops_before = drops;
    delivered_before = delivered;
    coincide_timeout = 0;
    hol_one(2, 4);
    run(60);
    grant_enable = 0;
    check(coincide_timeout == 1 && drops == drops_before && delivered == delivered_before + 1,
          $sformatf("grant in the timeout cycle wins (%0d coincidences)", coincide_timeout));

    // the output is fenced while the request is in flight: the grant discards the head
    grant_latency_min = 1;
    grant_latency_max = 3;
    cfg_hol_timeout = 16'd0;
    hold_requests = 1;
    grant_enable = 1;
    hol_one(4, 8);
    run(3);
    grant_enable = 0;
    want_fence[4] = 1'b1;
    drops_before = drops;
    delivered_before = delivered;
    run(5);
    hold_requests = 0;
    run(20);
    want_fence[4] = 1'b0;
    check(drops == drops_before + 1 && delivered == delivered_before && grant_discards > 0,
          "grant to a fenced output drops the head");
    run(20);
    check(grants == dones + grant_discards, "no done report for a discarded grant");

    // a SAQ head in Xoff times out, and the entry is then released normally
    cfg_hol_timeout = 16'd50;
    iso_start("before SAQ timeout");
    timeouts_before = timeouts;
    notify_now(make_prefix(2, turns(5, 3, 0)), 0, port_t'(PORT));
    send(turns(5, 3, 1), 8);
    run(80);
    check(timeouts == timeouts_before + 1 && model_packets() == 0, "SAQ head in Xoff timed out");
    notify_now(make_prefix(2, turns(5, 3, 0)), 1, port_t'(PORT));
    run(4);
    check(model_entries() == 0, "emptied SAQ released");
    iso_end("SAQ timeout");
    cfg_iso_en = 1'b0;

    // random traffic with a short timeout and slow, refusing grants
    cfg_hol_timeout = 16'd120;
    rx_enable = 1;
    grant_enable = 1;
    grant_percent = 20;
    refuse_percent = 20;
    grant_latency_max = 8;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    ready_percent = 70;
    run(15000);
    $display("[%0d] timeout: %0d heads timed out, %0d grants refused", cycle, timeouts,
             model_refusals);
    refuse_percent = 0;
    grant_latency_max = 3;
    grant_percent = 50;
    drain("timeout");
    cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);
  endtask

  // DIRECTED: BAD TRAILER AT AN INPUT HEAD
  task automatic bad_head_request(input int o, input int len);
    hold_requests = 1;
    grant_enable = 1;
    grant_mask = '0;
    grant_mask[o] = 1'b1;
    send(turns(o, 3, 0), len, 1);
    grant_enable = 0;
    check(rq_q.size() == 1 && rq_q[0] == o, "request made while the bad packet was written");
    run(30);
    check(queues[o].size() == 1 && req.head_eligible[o] === 1'b0 && busy_vec[o],
          "bad head with a request in flight is withdrawn and kept");
  endtask

  task automatic bad_trailer_test();
    int drops_before;
    int bad_before;
    int delivered_before;
    int bad_delivered_before;
    int unrecorded_before;
    int resolved;
    drain("before bad trailer");
    rx_enable = 0;
    grant_enable = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    ready_percent = 100;
    grant_percent = 100;
    cfg_hol_timeout = 16'd0;

    // trailer known before the head reaches the allocator
    bad_before = bad_drops;
    send(turns(6, 2, 0), 12, 1);
    run(8);
    check(bad_drops == bad_before + 1 && queues[6].size() == 0 && transfers.size() == 0,
          "bad head with no request dropped");

    // a bad packet queued behind a good head goes when it reaches the head
    bad_before = bad_drops;
    delivered_before = delivered;
    send(turns(6, 2, 0), 4, 0);
    send(turns(6, 2, 0), 4, 1);
    run(8);
    check(queues[6].size() == 2 && req.head_eligible[6] === 1'b1, "good head ahead of a bad one");
    grant_enable = 1;
    run(30);
    grant_enable = 0;
    check(bad_drops == bad_before + 1 && delivered == delivered_before + 1 && queues[6].size() == 0,
          "good head sent, bad packet behind it dropped");

    // trailer known while the request is in flight, then the request is refused
    drops_before = drops;
    bad_head_request(1, 24);
    check(drops == drops_before, "no drop while the request is in flight");
    refuse_next = 1;
    hold_requests = 0;
    resolved = cycle + 1;
    while (drops == drops_before && cycle < resolved + 20) step();
    check(drops == drops_before + 1 && queues[1].size() == 0 && cycle >= resolved + 1, $sformatf(
          "bad head dropped %0d cycles after the refusal", cycle - resolved));

    // trailer known while the request is in flight, then the request is granted
    drops_before = drops;
    delivered_before = delivered;
    bad_delivered_before = bad_delivered;
    bad_head_request(1, 24);
    hold_requests = 0;
    run(30);
    check(
        drops == drops_before && delivered == delivered_before + 1
            && bad_delivered == bad_delivered_before + 1,
        "late grant of a bad head sends it with a bad end");

    // trailer arrives after the grant, so the transfer ends bad
    drops_before = drops;
    delivered_before = delivered;
    bad_delivered_before = bad_delivered;
    grant_mask = '1;
    grant_enable = 1;
    send(turns(5, 0, 0), MAX_PLEN, 1);
    run(30);
    grant_enable = 0;
    check(
        drops == drops_before && delivered == delivered_before + 1
            && bad_delivered == bad_delivered_before + 1,
        "bad trailer after the grant");

    // more bad packets behind one head than the port has records
    bad_before = bad_drops;
    delivered_before = delivered;
    bad_delivered_before = bad_delivered;
    unrecorded_before = bad_unrecorded;
    send(turns(2, 1, 0), 2, 0);
    for (int n = 0; n <= BAD_RECORDS; n++) send(turns(2, 1, 0), 1 + n % 3, 1);
    run(8);
    check(queues[2].size() == BAD_RECORDS + 2 && bad_unrecorded == unrecorded_before + 1,
          "every record in use");
    grant_enable = 1;
    run(200);
    grant_enable = 0;
    check(
        bad_drops == bad_before + BAD_RECORDS && delivered == delivered_before + 2
            && bad_delivered == bad_delivered_before + 1 && queues[2].size() == 0,
        $sformatf(
        "%0d bad packets dropped at the head, the unrecorded one sent", bad_drops - bad_before));

    grant_mask = '1;
    grant_percent = 50;
    ready_percent = 70;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);
    rx_enable = 1;
    grant_enable = 1;
    drain("bad trailer");
  endtask

  // DIRECTED: SAQ RESERVE AT THE BOUNDARY
  task automatic reserve_boundary_test();
    prefix_t entry;
    int refused_before;
    iso_start("before reserve boundary");
    entry = make_prefix(2, turns(2, 5, 0));
    promised = IN_CELLS - SAQ_BOUND_CELLS + 1;
    run(2);
    refused_before = seen_refusals;
    notify_now(entry, 0, port_t'(PORT));
    run(4);
    check(entry_of(entry) < 0 && seen_refusals == refused_before + 1,
          "allocation refused with 39 cells neither promised nor reserved");
    promised = IN_CELLS - SAQ_BOUND_CELLS;
    run(2);
    notify_now(entry, 0, port_t'(PORT));
    run(2);
    check(entry_of(entry) >= 0, "allocation made with 40 cells");
    promised = 0;
    notify_now(entry, 1, port_t'(PORT));
    iso_end("reserve boundary");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: BUFFER FLUSH
  // The buffer reports a fault under isolation traffic. The side refuses headers busy and
  // withdraws its heads, flushes once the allocator lets go, reports every packet and resumes.
  task automatic flush_test();
    int walk_before;
    int flushes_before;
    int nulled_before;
    iso_start("before flush");
    cfg_refresh_cycles = 16'd96;
    iso_traffic = 1;
    notify_percent = 3;
    rx_enable = 1;
    grant_enable = 1;
    grant_percent = 35;
    ready_percent = 60;
    abort_percent = 3;
    bad_percent = 3;
    for (int round = 0; round < 3; round++) begin
      run(3000);
      walk_before = expected_walk_drops;
      flushes_before = flushes;
      nulled_before = nulled_seen;
      fault_now = 1;
      step();
      while (flushes == flushes_before && cycle < 2000000) step();
      while (side_fenced && cycle < 2000000) step();
      run(600);
      $display("[%0d] flush: %0d packets dropped, %0d granted packets ended bad", cycle,
               expected_walk_drops - walk_before, nulled_seen - nulled_before);
    end
    notify_percent = 0;
    iso_traffic = 0;
    ready_percent = 70;
    iso_end("flush");
    check(walk_drops == expected_walk_drops, $sformatf(
          "flushed packets reported %0d expected %0d", walk_drops, expected_walk_drops));
    cfg_iso_en = 1'b0;
  endtask

  // RANDOM ISOLATION TRAFFIC
  task automatic iso_random_test(input int cycles, input int xoff, input int xon,
                                 input int ack = 60);
    iso_start("before random isolation");
    cfg_xoff_cells = cell_cnt_t'(xoff);
    cfg_xon_cells = cell_cnt_t'(xon);
    cfg_refresh_cycles = 16'd96;
    iso_traffic = 1;
    notify_percent = 3;
    ack_percent = ack;
    rx_enable = 1;
    grant_enable = 1;
    grant_percent = 35;
    load_percent = 70;
    abort_percent = 3;
    bad_percent = 3;
    word_percent = 90;
    for (int n = 0; n < cycles / 500; n++) begin
      int choice;
      run(500);
      choice = $urandom_range(0, 99);
      if (choice < 10) begin
        want_other_rst[HOT_OUT[$urandom_range(0, 1)]] = 1'b1;
        run($urandom_range(1, 6));
        want_other_rst = '0;
      end else if (choice < 15) begin
        cfg_iso_en = 1'b0;
        run(300);
        cfg_iso_en = 1'b1;
      end else if (choice < 20) begin
        // The buffer rebuilds its free list after the reset, which the model does not time.
        notify_percent = 0;
        iso_checks = 0;
        port_reset($urandom_range(1, 6), 0);
        run(2);
        while (int'(bufstat.avail_cells) < IN_CELLS - model_used) step();
        notify_percent = 3;
        iso_checks = 1;
      end
      grant_percent = $urandom_range(10, 80);
    end
    notify_percent = 0;
    iso_traffic = 0;
    load_percent = 60;
    iso_end("random isolation");
    cfg_iso_en = 1'b0;
  endtask

  // DIRECTED: BACK AT IN_XOFF WITH THE XON OWED
  // IN_XON is one cell below IN_XOFF. The SAQ enters link Xoff, its XOFF is taken, one packet
  // leaves and the XON is held back, and the next packet takes the SAQ to IN_XOFF again a few
  // cycles later. The SAQ never left link Xoff upstream, so its next XOFF waits for the gap.
  task automatic xoff_reentry_test();
    prefix_t entry;
    int k;
    int xoff_before;
    int xon_before;
    int grants_before;
    int taken_at;
    iso_start("before xoff reentry");
    cfg_xoff_cells = cell_cnt_t'(9);
    cfg_xon_cells = cell_cnt_t'(8);
    entry = make_prefix(2, turns(4, 1, 0));
    notify_now(entry, 0, port_t'(PORT));
    notify_now(entry, 1, port_t'(PORT));
    k = entry_of(entry);
    check(k >= 0 && !m_blocked[k], "entry ready for the reentry test");

    // one cell, then eight to IN_XOFF
    ack_percent = 0;
    send(turns(4, 1, 0), 1);
    send(turns(4, 1, 1), 32);
    check(m_link_xoff[k] && m_xoff_owed[k], "link Xoff at IN_XOFF");
    xoff_before = xoff_words;
    xon_before = xon_words;
    ack_percent = 100;
    while (xoff_words == xoff_before) step();
    taken_at = cycle;
    ack_percent = 0;

    // the one-cell packet leaves, the XON waits
    grants_before = grants;
    grant_enable = 1;
    grant_percent = 100;
    while (grants == grants_before) step();
    grant_enable = 0;
    while (!m_xon_owed[k]) step();
    send(turns(4, 1, 2), 1);
    check(m_link_xoff[k] && !m_xon_owed[k] && m_xoff_owed[k], $sformatf(
          "back in link Xoff with the XON dropped, %0d cycles after the XOFF", cycle - taken_at));
    check(cycle - taken_at < CTRL_MIN_GAP, "reentry inside the gap");
    ack_percent = 100;
    run(2 * CTRL_MIN_GAP);
    check(xoff_words == xoff_before + 2 && xon_words == xon_before, $sformatf(
          "%0d XOFF and %0d XON words after the reentry, expected 2 and 0",
          xoff_words - xoff_before, xon_words - xon_before));
    iso_end("xoff reentry");
    cfg_iso_en = 1'b0;
  endtask

  // RANDOM: SAQS FLAPPING AROUND THEIR THRESHOLDS
  // With IN_XON one cell below IN_XOFF a SAQ often comes back to IN_XOFF while its XON is
  // still owed, and its XOFF must then keep the gap.
  task automatic xoff_flap_test();
    for (int xoff = 2; xoff <= 8; xoff++) iso_random_test(4000, xoff, xoff - 1, 10);
  endtask

  // RANDOM: FLAPPING WITH LATE ACKNOWLEDGES
  // One SAQ takes one-cell packets and is granted at random, so it flaps around IN_XOFF with
  // IN_XON one cell below. Flow control takes a word in one cycle of four, so the SAQ often
  // comes back to IN_XOFF while its XON waits under the request, which must stay up until it
  // is taken.
  task automatic xoff_flap_late_test();
    prefix_t entry;
    int returns_before;
    iso_start("before late flapping");
    entry = make_prefix(2, turns(4, 1, 0));
    returns_before = reentries_requested;
    for (int xoff = 2; xoff <= 8; xoff++) begin
      cfg_xoff_cells = cell_cnt_t'(xoff);
      cfg_xon_cells  = cell_cnt_t'(xoff - 1);
      ack_percent    = 25;
      grant_enable   = 1;
      for (int n = 0; n < 300; n++) begin
        if (entry_of(entry) < 0) begin
          notify_now(entry, 0, port_t'(PORT));
          notify_now(entry, 1, port_t'(PORT));
        end
        grant_percent = $urandom_range(5, 30);
        send(turns(4, 1, $urandom_range(0, 7)), $urandom_range(0, 3) == 0 ? 8 : 4);
        run($urandom_range(0, 6));
      end
    end
    grant_percent = 50;
    check(reentries_requested - returns_before > 0, $sformatf(
          "%0d returns to IN_XOFF with the XON under the request", reentries_requested - returns_before));
    iso_end("late flapping");
    cfg_iso_en = 1'b0;
  endtask

  // CAM UNIT TEST
  task automatic flip_unit_cam(input int copy, input int k, input int bit_index);
    unit_copies = u_cam.copy_q;
    unit_copies[copy][k][bit_index] = ~unit_copies[copy][k][bit_index];
    force u_cam.copy_q = unit_copies;
    release u_cam.copy_q;
  endtask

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
  logic [NSAQ-1:0] cam_match;
  logic [NSAQ-1:0] cam_lost;
  logic cam_repair_valid;
  logic [SAQ_W-1:0] cam_repair_index;
  logic cam_lost_valid;
  logic [SAQ_W-1:0] cam_lost_index;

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
      .lookup_match(cam_match),
      .entry_lost  (cam_lost),
      .repair_valid(cam_repair_valid),
      .repair_index(cam_repair_index),
      .lost_valid  (cam_lost_valid),
      .lost_index  (cam_lost_index)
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
        check(
            cam_entry_valid[k] === model_valid[k] && cam_lost[k] === 1'b0
                && cam_match[k] === (model_valid[k] && prefix_match(
            cam_route, model_entry[k])), "cam entry state and match vector");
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

    // one copy flipped, then both
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
    cam_free_valid = 1'b0;
    cam_set_valid = 1'b1;
    cam_set_index = 2'd1;
    cam_set_prefix = '{len: 4'd3, prefix: route_t'(9'o123)};
    cam_route = route_t'(9'o123);
    @(posedge clk);
    #1;
    cam_set_valid = 1'b0;
    #1;
    check(cam_lost[1] === 1'b0 && cam_repair_valid === 1'b0 && cam_match[1] === 1'b1,
          "clean entry after a set");
    flip_unit_cam(0, 1, 2);
    #1;
    check(
        cam_repair_valid === 1'b1 && cam_repair_index === 2'd1 && cam_lost[1] === 1'b0
            && cam_match[1] === 1'b1 && cam_entry[1] === cam_set_prefix,
        "one bad copy is repaired and the entry still matches");
    @(posedge clk);
    #1;
    check(cam_repair_valid === 1'b0 && cam_match[1] === 1'b1, "repair reported once");
    @(posedge clk);
    #1;
    check(cam_repair_valid === 1'b0 && u_cam.copy_q[0][1] === u_cam.copy_q[1][1], "copy rewritten");
    flip_unit_cam(0, 1, 4);
    flip_unit_cam(1, 1, 4);
    #1;
    check(
        cam_lost[1] === 1'b1 && cam_lost_valid === 1'b1 && cam_lost_index === 2'd1
            && cam_match[1] === 1'b0,
        "both copies bad: the entry is lost and stops matching");
    @(posedge clk);
    #1;
    check(cam_lost[1] === 1'b1 && cam_lost_valid === 1'b0, "lost reported once, entry stays lost");
    cam_clear = 1'b1;
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
  endtask

  // One copy of entry 2 is flipped, and in the next cycle, in which the other copy is written
  // back over it, that source copy takes one flip or two. The entry must end lost and reported
  // once, and never with one wrong prefix in both copies.
  task automatic cam_repair_source_test(input int flips);
    prefix_t p;
    int first_bit;
    int second_bit;
    p = '{len: 4'd2, prefix: route_t'(6'o52)};
    @(posedge clk);
    #1;
    cam_clear = 1'b1;
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
    cam_set_valid = 1'b1;
    cam_set_index = 2'd2;
    cam_set_prefix = p;
    cam_route = route_t'(6'o52);
    @(posedge clk);
    #1;
    cam_set_valid = 1'b0;
    #1;
    check(cam_lost[2] === 1'b0 && cam_match[2] === 1'b1, "repair source: clean entry after a set");
    flip_unit_cam(0, 2, 1);
    #1;
    check(cam_repair_valid === 1'b1 && cam_repair_index === 2'd2 && cam_lost[2] === 1'b0,
          "repair source: first copy chosen for repair");
    @(posedge clk);
    #1;
    first_bit = $urandom_range(34);
    second_bit = (first_bit + $urandom_range(34, 1)) % 35;
    flip_unit_cam(1, 2, first_bit);
    if (flips == 2) flip_unit_cam(1, 2, second_bit);
    #1;
    check(
        cam_lost[2] === 1'b1 && cam_lost_valid === 1'b1 && cam_lost_index === 2'd2
              && cam_match[2] === 1'b0 && cam_repair_valid === 1'b0,
        $sformatf("repair source, %0d flips: entry not lost and reported in the repair cycle", flips
        ));
    @(posedge clk);
    #1;
    check(cam_lost[2] === 1'b1 && cam_lost_valid === 1'b0 && cam_match[2] === 1'b0, $sformatf(
          "repair source, %0d flips: entry not kept lost or reported twice", flips));
    check(!(u_cam.copy_q[0][2] === u_cam.copy_q[1][2] && u_cam.copy_q[0][2][33:0] !== p), $sformatf(
          "repair source, %0d flips: one wrong prefix in both copies", flips));
    repeat (3) @(posedge clk);
    #1;
    check(
        cam_lost[2] === 1'b1 && cam_entry_valid[2] === 1'b1 && cam_lost_valid === 1'b0
              && cam_repair_valid === 1'b0,
        $sformatf("repair source, %0d flips: lost entry changed before its free", flips));
    cam_clear = 1'b1;
    @(posedge clk);
    #1;
    cam_clear = 1'b0;
  endtask

  // Random traffic after a directed discard test, then the discard events of the whole run
  // against the model's
  task automatic random_tail_events(input string phase);
    grant_enable = 1;
    abort_percent = 5;
    bad_percent = 5;
    word_percent = 80;
    ready_percent = 70;
    rx_enable = 1;
    run(2000);
    drain(phase);
    check(expected_timeout_events == seen_timeout_events, $sformatf(
          "timeout events %0d expected %0d", seen_timeout_events, expected_timeout_events));
    check(expected_fence_events == seen_fence_events, $sformatf(
          "fenced drop events %0d expected %0d", seen_fence_events, expected_fence_events));
  endtask

  // DIRECTED: DISCARD EVENTS WHILE THE BUFFER REPORTS
  // The buffer reports a corrected error in every cycle while queue 2 times out head after
  // head and the heads of queue 4 go to a fenced output. Buffer events go out first, so the
  // discard events wait behind them, and every discard must still give one event.
  localparam int DROP_EVENT_PKTS = 4;

  task automatic drop_events_test();
    int timeout_before;
    int fence_before;
    int expected_timeout_before;
    int expected_fence_before;
    int queue2_before;
    int queue4_before;
    int waited;
    drain("before drop events");
    rx_enable = 0;
    grant_enable = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    ready_percent = 100;
    cfg_hol_timeout = 16'd4;
    want_fence[4] = 1'b1;
    timeout_before = seen_timeout_events;
    fence_before = seen_fence_events;
    expected_timeout_before = expected_timeout_events;
    expected_fence_before = expected_fence_events;
    queue2_before = seen_drop_events[2];
    queue4_before = seen_drop_events[4];
    buf_event = error_event(UNIT_INQ, ERR_DATA_SBE, '0);
    buf_events_on = 1;
    seen_buf_events = 0;
    buf_event_cycles = 0;
    buf_event_now = 1;
    run(2);

    for (int n = 0; n < DROP_EVENT_PKTS; n++) begin
      send(turns(2, 1, 0), $urandom_range(1, MAX_PLEN));
      send(turns(4, 1, 0), $urandom_range(1, MAX_PLEN));
    end
    waited = 0;
    while ((queues[2].size() > 0 || queues[4].size() > 0 || discard_wait.size() > 0)
           && waited < 1000) begin
      step();
      waited++;
    end
    run(4);
    buf_event_now = 0;
    run(20);
    buf_events_on = 0;
    want_fence[4] = 1'b0;
    cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);

    check(queues[2].size() == 0 && queues[4].size() == 0, "drop events: every head discarded");
    check(seen_buf_events >= buf_event_cycles, $sformatf(
          "drop events: %0d buffer events for %0d cycles", seen_buf_events, buf_event_cycles));
    check(expected_timeout_events - expected_timeout_before == DROP_EVENT_PKTS
              && expected_fence_events - expected_fence_before == DROP_EVENT_PKTS,
          "drop events: model saw every head time out or meet the fence");
    check(seen_timeout_events - timeout_before == DROP_EVENT_PKTS
              && seen_drop_events[2] - queue2_before == DROP_EVENT_PKTS, $sformatf(
          "drop events: %0d HOL_TIMEOUT events for %0d timed-out heads",
          seen_timeout_events - timeout_before, DROP_EVENT_PKTS));
    check(seen_fence_events - fence_before == DROP_EVENT_PKTS
              && seen_drop_events[4] - queue4_before == DROP_EVENT_PKTS, $sformatf(
          "drop events: %0d FENCED_DROP events for %0d fenced heads",
          seen_fence_events - fence_before, DROP_EVENT_PKTS));

    random_tail_events("after drop events");
  endtask

  // DIRECTED: DROP REASON CHANGED BEFORE THE DROP
  // Each trial holds one head under a fence of its output, a fence of the own port or an
  // expired timeout, and lifts that reason after a number of cycles that the trials step
  // through. One of them lifts it between the cycle that decides the drop and the drop itself.
  // Every trial must either keep the packet or drop it with the event of its reason. The
  // timeout stays off while the packet is written, so its head has expired as soon as the
  // shortest timeout is set.
  localparam int CLEAR_SWEEP_CYCLES = 12;

  task automatic clear_race_test();
    string kind_name[3] = '{"output fence", "own fence", "timeout"};
    drain("before clear race");
    rx_enable = 0;
    grant_enable = 0;
    abort_percent = 0;
    bad_percent = 0;
    word_percent = 100;
    ready_percent = 100;
    grant_percent = 100;
    cfg_hol_timeout = 16'd0;
    for (int kind = 0; kind < 3; kind++) begin
      int gone_before;
      int kind_drops;
      gone_before = reason_gone_drops;
      kind_drops  = 0;
      for (int hold = 1; hold <= CLEAR_SWEEP_CYCLES; hold++) begin
        int o;
        int drops_before;
        int stat_before;
        int fence_before;
        int timeout_before;
        int queue_before;
        int waited;
        o = (PORT + 1 + hold % (NPORT - 1)) % NPORT;
        drops_before = drops;
        stat_before = stat_drops;
        fence_before = seen_fence_events;
        timeout_before = seen_timeout_events;
        queue_before = seen_drop_events[o];
        send(turns(o, 1, 0), $urandom_range(1, MAX_PLEN));
        while (queues[o].size() == 0 || req.head_valid[o] !== 1'b1) step();
        if (kind == 0) want_fence[o] = 1'b1;
        if (kind == 1) want_fence[PORT] = 1'b1;
        if (kind == 2) cfg_hol_timeout = 16'd1;
        run(hold);
        want_fence = '0;
        cfg_hol_timeout = 16'd0;
        run(10);

        check(drops - drops_before == 1 - queues[o].size(), $sformatf(
              "clear race, %s held %0d cycles: packet dropped or kept", kind_name[kind], hold));
        check(stat_drops - stat_before == drops - drops_before, $sformatf(
              "clear race, %s held %0d cycles: %0d drops counted for %0d",
              kind_name[kind],
              hold,
              stat_drops - stat_before,
              drops - drops_before
              ));
        check(
            seen_fence_events - fence_before == (kind < 2 ? drops - drops_before : 0)
                  && seen_timeout_events - timeout_before == (kind == 2 ? drops - drops_before : 0)
                  && seen_drop_events[o] - queue_before == drops - drops_before,
            $sformatf(
            "clear race, %s held %0d cycles: %0d drops, %0d FENCED_DROP, %0d HOL_TIMEOUT",
            kind_name[kind],
            hold,
            drops - drops_before,
            seen_fence_events - fence_before,
            seen_timeout_events - timeout_before
            ));
        kind_drops += drops - drops_before;

        grant_enable = 1;
        waited = 0;
        while ((queues[o].size() > 0 || transfers.size() > 0) && waited < 1000) begin
          step();
          waited++;
        end
        grant_enable = 0;
        check(queues[o].size() == 0, $sformatf(
              "clear race, %s held %0d cycles: kept packet delivered", kind_name[kind], hold));
      end
      check(reason_gone_drops > gone_before && kind_drops > 0, $sformatf(
            "clear race, %s: %0d drops, %0d after their reason was lifted",
            kind_name[kind],
            kind_drops,
            reason_gone_drops - gone_before
            ));
    end

    cfg_hol_timeout = 16'(DEF_HOL_TIMEOUT);
    grant_percent = 50;
    random_tail_events("after clear race");
    check(expected_stat_drops == stat_drops, $sformatf(
          "drop counts %0d expected %0d", stat_drops, expected_stat_drops));
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] FAIL watchdog", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // MAIN
  string only;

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
    if ($value$plusargs("test=%s", only)) begin
      stepping = 1;
      run(600);
      drain("warm-up");
      if (only == "xoff_reentry") begin
        xoff_reentry_test();
        xoff_flap_test();
      end else if (only == "xoff_flap_late") begin
        xoff_flap_late_test();
      end
      else if (only == "drop_events") drop_events_test();
      else if (only == "promised_room") promised_room_test();
      else if (only == "clear_race") clear_race_test();
      else if (only == "lost_commit") lost_commit_test();
      else fail($sformatf("unknown test %s", only));
      $display("isolation: %0d XOFF and %0d XON words", xoff_words, xon_words);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "inq_tb failed");
      $finish;
    end
    cam_test(3000);
    cam_repair_source_test(1);
    cam_repair_source_test(2);
    stepping = 1;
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
    alloc_test();
    marker_test(1);
    marker_test(0);
    xoff_test();
    release_test();
    bound_test();
    credit_reserve_test();
    repair_test();
    lost_test();
    lookup_alloc_test();
    write_after_test();
    model_case_tests();
    reserve_boundary_test();
    alloc_events_test();
    spender_test();
    hol_test();
    bad_trailer_test();
    rate_test();
    flush_test();
    iso_random_test(20000, DEF_XOFF_CELLS, DEF_XON_CELLS);
    iso_random_test(10000, 8, 4);
    check(refused_allocs == seen_refusals, $sformatf(
          "refusal events %0d expected %0d", seen_refusals, refused_allocs));
    $display(
        "isolation: %0d allocations, %0d releases, %0d refused, %0d XOFF and %0d XON words, %0d busy refusals, largest SAQ %0d cells, %0d model mismatches in the forced fault run",
        allocations, releases, refused_allocs, xoff_words, xon_words, busy_refusals, max_saq_cells,
        quiet_mismatches);
    check(expected_credit_errors == seen_credit_errors, $sformatf(
          "credit error events %0d expected %0d", seen_credit_errors, expected_credit_errors));
    check(expected_parity_errors == seen_parity_errors, $sformatf(
          "CAM parity events %0d expected %0d", seen_parity_errors, expected_parity_errors));
    check(expected_lost_events == seen_lost_events, $sformatf(
          "CAM lost events %0d expected %0d", seen_lost_events, expected_lost_events));
    check(expected_timeout_events == seen_timeout_events, $sformatf(
          "timeout events %0d expected %0d", seen_timeout_events, expected_timeout_events));
    check(expected_fence_events == seen_fence_events, $sformatf(
          "fenced drop events %0d expected %0d", seen_fence_events, expected_fence_events));
    check(expected_flush_events == seen_flush_events, $sformatf(
          "flush events %0d expected %0d", seen_flush_events, expected_flush_events));
    check(expected_stat_drops == stat_drops, $sformatf(
          "drop counts %0d expected %0d", stat_drops, expected_stat_drops));
    check(grants == dones + grant_discards, $sformatf(
          "grants %0d done reports %0d discarded grants %0d", grants, dones, grant_discards));
    $display(
        "grants beside a drop %0d, accepted %0d delivered %0d (%0d from isolation queues) dropped %0d grants %0d closed %0d",
        coincide, accepted, delivered, saq_delivered, drops, grants, closes);
    check(closes > 0 && saq_delivered > 0 && drops > 0,
          "reset close, isolation and fence cases ran");
    $display("bad trailers: %0d dropped at a head, %0d sent with a bad end, %0d not recorded",
             bad_drops, bad_delivered, bad_unrecorded);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "inq_tb failed");
    $finish;
  end

endmodule
