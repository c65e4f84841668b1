// Isolation entry control of one input port: allocation, markers, Xoff state and release.
module pc_inq_iso
  import pc_pkg::*;
#(
    parameter  int PORT    = 0,
    parameter  int COUNT_W = 10,                       // packets per queue, modulo
    localparam int IW      = SAQ_W,
    localparam int GAP_W   = $clog2(CTRL_MIN_GAP + 1)
) (
    input logic clk,
    input logic flush,

    // CONFIGURATION
    input logic                  iso_en,
    input cell_cnt_t             xoff_cells,
    input cell_cnt_t             xon_cells,
    input logic      [     15:0] refresh_cycles,
    input logic      [NPORT-1:0] output_gone,     // output in reset or fenced

    // INTERNAL NOTIFICATION
    input logic    notify_valid,
    input logic    notify_xon,
    input prefix_t notify_prefix,
    input port_t   notify_sender,

    // COMMIT AND DEQUEUE
    input logic                  enq_valid,
    input iq_t                   enq_q,
    input logic       [NSAQ-1:0] enq_saq,         // enq_valid into each SAQ
    input pkt_cells_t            enq_cells,
    input logic                  bound_refused,
    input logic       [  IW-1:0] bound_index,
    input logic                  deq_valid,
    input iq_t                   deq_q,
    input cell_cnt_t  [ NDQ-1:0] dq_cells,
    input cell_cnt_t  [NSAQ-1:0] saq_cells,       // queued and granted, not yet freed
    input logic       [NSAQ-1:0] saq_empty,
    input cell_cnt_t             avail_cells,
    input cell_cnt_t             promised_cells,
    input cell_cnt_t             avail_shown,     // available cells shown to flow control
    input logic       [     7:0] credit_window,
    input logic       [NSAQ-1:0] lookup_hold,     // a header in either lookup stage matches
    input logic                  drop_all,        // buffer flush, every packet leaves

    // CAM
    output logic cam_set_valid,
    output logic [IW-1:0] cam_set_index,
    output prefix_t cam_set_prefix,
    output logic cam_free_valid,
    output logic [IW-1:0] cam_free_index,
    input logic [NSAQ-1:0] cam_valid,
    input prefix_t [1:0][NSAQ-1:0] cam_copy,  // both copies of each entry, parity unchecked
    input logic [NSAQ-1:0] cam_second,  // the first copy fails its parity
    input logic [NSAQ-1:0] cam_fault,
    output port_t [NSAQ-1:0] saq_out,

    // ENTRY STATE
    output logic [NSAQ-1:0] blocked,
    output logic [NSAQ-1:0] xoff,

    // UPSTREAM XOFF AND XON
    output logic    xoff_req,
    output logic    xoff_xon,
    output prefix_t xoff_prefix,
    input  logic    xoff_ack,

    // EVENTS
    output logic    alloc_next,     // a request enters the second allocation stage
    output logic    alloc_refused,
    output prefix_t refused_prefix
);

  // Internal notification
  logic notify_len_ok;
  prefix_t notify_masked;
  logic [NSAQ-1:0] notify_exact;
  logic notify_hit;
  logic notify_alloc;
  logic [NSAQ-1:0] notify_equal;  // entry holds the notified prefix, usable or not
  logic [NSAQ-1:0] notify_shorter;  // entry prefix is a proper prefix of the notified one

  // Compares of each CAM copy
  logic [1:0][NSAQ-1:0] copy_equal;  // copy holds the notified prefix
  logic [1:0][NSAQ-1:0] copy_shorter;
  logic [1:0][NSAQ-1:0] copy_commit_turn;  // copy holds the one turn of the committing queue
  logic [1:0][NSAQ-1:0] copy_detect_turn;  // copy holds the one turn of the pending detection
  logic [1:0][NSAQ-1:0] copy_detect_equal;

  // Detection
  logic detect_exact;  // a usable entry holds the prefix of the committing queue
  logic [NPORT-1:0] detect_pending;
  logic detect_raise;
  logic detect_found;
  port_t detect_port;

  // Allocation, first stage
  logic alloc_want;
  logic alloc_from_notify;
  port_t alloc_detect_port;
  logic [NSAQ-1:0] detect_equal;  // entry holds the detection prefix
  logic detect_held;  // a usable entry holds the pending detection prefix

  // Allocation, second stage
  logic req_valid;
  logic req_from_notify;
  prefix_t req_notify_prefix;
  port_t req_detect_port;
  logic [NSAQ-1:0] req_notify_equal;
  logic [NSAQ-1:0] req_notify_shorter;
  logic [NSAQ-1:0] req_detect_equal;
  prefix_t req_prefix;
  logic [NSAQ-1:0] req_exact;
  logic [NSAQ-1:0] req_shorter;
  logic [NSAQ-1:0] req_usable;
  turns_t [NSAQ-1:0] req_len;
  logic last_set_valid;
  logic [IW-1:0] last_set_index;
  prefix_t last_set_prefix;
  logic [NSAQ-1:0] live_now;
  logic [NSAQ-1:0] exact_now;
  logic [NSAQ-1:0] shorter_now;
  turns_t [NSAQ-1:0] len_now;
  logic [NSAQ-1:0] parent_onehot;
  iq_t parent_q;
  logic req_notified;  // an internal XOFF or XON for the request's prefix in this cycle
  logic free_found;
  logic [IW-1:0] free_slot;
  logic [CELL_CNT_W:0] window_need;
  logic [CELL_CNT_W:0] window_need_last;
  logic [CELL_CNT_W:0] window_need_before;
  logic [CELL_CNT_W:0] promised_need_last;
  logic reserve_ok;
  logic allocate;

  // Link Xoff
  logic [NSAQ-1:0] link_xoff;
  logic [NSAQ-1:0] xoff_owed;
  logic [NSAQ-1:0] xon_owed;
  logic [NSAQ-1:0] enter_xoff;
  logic [NSAQ-1:0] xon_held;  // XON owed and not taken in this cycle
  logic [NSAQ-1:0] leave_xoff;
  logic [NSAQ-1:0] resend;  // without the refresh tick
  logic [NSAQ-1:0] tick_resend;
  logic [NSAQ-1:0] xoff_owed_ticked;
  logic [NSAQ-1:0] gap_open;
  logic [GAP_W-1:0] gap_count[NSAQ];
  logic [NSAQ-1:0] link_xoff_next;
  logic [NSAQ-1:0] xoff_owed_next;
  logic [NSAQ-1:0] xon_owed_next;
  logic [GAP_W-1:0] gap_next[NSAQ];
  logic send_found_next;
  logic send_xon_next;
  logic [IW-1:0] send_index_next;
  logic [NSAQ-1:0] send_onehot_next;
  prefix_t [NSAQ-1:0] link_prefix_next;
  logic [16:0] refresh_ahead;  // cycles since the last tick, plus one
  logic refresh_tick;
  logic send_found;
  logic send_xon;
  logic [IW-1:0] send_index;

  // Release
  logic [NSAQ-1:0] commit_hit;
  logic [NSAQ-1:0] release_ok;

  // Entry copies for link words and heads
  prefix_t [NSAQ-1:0] link_prefix;
  logic [NSAQ-1:0] usable;  // valid and not lost

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      commit_hit[k] = enq_saq[k];
      usable[k] = cam_valid[k] && !cam_fault[k];
    end
  end

  // ENTRY COPIES
  // Link words and head outputs read a copy taken at allocation, so a lost entry still sends
  // its XON with the right prefix and its packets still go to the right output. The copies
  // are reset, because the fence of every SAQ head is formed from its output whether or not
  // the entry is valid.
  always_ff @(posedge clk) begin
    if (flush) link_prefix <= '0;
    else if (cam_set_valid) link_prefix[cam_set_index] <= cam_set_prefix;
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) saq_out[k] = link_prefix[k].prefix[TURN_W-1:0];
  end

  // INTERNAL NOTIFICATION
  assign notify_len_ok = notify_prefix.len != '0 && notify_prefix.len <= turns_t'(NTURN);
  assign notify_masked.len = notify_prefix.len;
  assign notify_masked.prefix = notify_prefix.prefix & prefix_mask(notify_prefix.len);

  // COPY COMPARES
  // Each copy is compared on its own and the parity of the first copy only picks the one-bit
  // result, so no wide select of the good copy sits ahead of a compare on the allocation,
  // detection and release paths.
  function automatic logic one_turn(input prefix_t entry, input port_t port);
    return entry.len == turns_t'(1) && entry.prefix[TURN_W-1:0] == port;
  endfunction

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < NSAQ; k++) begin
        copy_equal[c][k] = cam_copy[c][k] == notify_masked;
        copy_shorter[c][k] = cam_copy[c][k].len < notify_masked.len &&
            prefix_match(notify_masked.prefix, cam_copy[c][k]);
        copy_commit_turn[c][k] = one_turn(cam_copy[c][k], enq_q[PORT_W-1:0]);
        copy_detect_turn[c][k] = one_turn(cam_copy[c][k], detect_port);
        copy_detect_equal[c][k] = cam_copy[c][k].len == turns_t'(1)
            && cam_copy[c][k].prefix == route_t'(detect_port);
      end
    end
  end

  always_comb begin
    notify_hit = 1'b0;
    for (int k = 0; k < NSAQ; k++) begin
      notify_equal[k] = copy_equal[cam_second[k]][k];
      notify_exact[k] = notify_valid && notify_len_ok && usable[k] && notify_equal[k];
      notify_hit |= notify_exact[k];
      notify_shorter[k] = copy_shorter[cam_second[k]][k];
    end
  end

  assign notify_alloc = notify_valid && notify_len_ok && !notify_xon && !notify_hit
      && notify_sender == port_t'(PORT) && iso_en;

  // DETECTION
  // A request is raised by a commit that leaves its detection queue at the threshold and is
  // served in a later cycle, lowest output first. Each entry is compared with the committing
  // queue directly, so the entries, which wait for the parity of the copies, drive no select.
  always_comb begin
    detect_exact = 1'b0;
    for (int k = 0; k < NSAQ; k++) detect_exact |= usable[k] && copy_commit_turn[cam_second[k]][k];
  end

  assign detect_raise = enq_valid && enq_q < iq_t'(NDQ) && iso_en
      && (dq_cells[enq_q[PORT_W-1:0]] + cell_cnt_t'(enq_cells)) >= xoff_cells
      && !detect_exact;

  always_comb begin
    detect_found = 1'b0;
    detect_port  = '0;
    for (int o = NPORT - 1; o >= 0; o--) begin
      if (detect_pending[o]) begin
        detect_found = 1'b1;
        detect_port  = port_t'(o);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      detect_pending <= '0;
    end else begin
      if (!notify_alloc && detect_found) detect_pending[detect_port] <= 1'b0;
      if (detect_raise) detect_pending[enq_q[PORT_W-1:0]] <= 1'b1;
    end
  end

  // ALLOCATION, FIRST STAGE
  // The request is picked and compared with the CAM as it stands now. The second stage fixes
  // up the one entry written and the entries freed in this cycle. Both candidates are compared
  // with every entry at once and registered, and the pick is registered beside them and
  // selects in the second stage. The notification hit waits for the parity of the copies, so
  // it is followed by no second compare and drives no wide select. No entry is shorter than a
  // detection prefix, which has one turn.
  always_comb begin
    alloc_from_notify = notify_alloc;
    alloc_detect_port = detect_port;
    detect_held = 1'b0;
    for (int k = 0; k < NSAQ; k++) detect_held |= usable[k] && copy_detect_turn[cam_second[k]][k];
    alloc_want = notify_alloc || (detect_found && iso_en && !detect_held);
    for (int k = 0; k < NSAQ; k++) detect_equal[k] = copy_detect_equal[cam_second[k]][k];
  end

  assign alloc_next = alloc_want;

  always_ff @(posedge clk) begin
    if (flush) begin
      req_valid <= 1'b0;
      last_set_valid <= 1'b0;
    end else begin
      req_valid <= alloc_want;
      last_set_valid <= cam_set_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_from_notify <= alloc_from_notify;
    req_notify_prefix <= notify_masked;
    req_detect_port <= alloc_detect_port;
    req_notify_equal <= notify_equal;
    req_notify_shorter <= notify_shorter;
    req_detect_equal <= detect_equal;
    req_usable <= usable;
    for (int k = 0; k < NSAQ; k++) req_len[k] <= cam_copy[cam_second[k]][k].len;
    last_set_index  <= cam_set_index;
    last_set_prefix <= cam_set_prefix;
  end

  // ALLOCATION, SECOND STAGE
  // The entry written last cycle is compared here, from registers, and every other entry
  // keeps its first-stage result while it stays valid. The lost flags are also those of the
  // first stage, to keep the parity checks of the CAM copies off this path.
  always_comb begin
    req_prefix  = req_notify_prefix;
    req_exact   = req_notify_equal;
    req_shorter = req_notify_shorter;
    if (!req_from_notify) begin
      req_prefix.len = turns_t'(1);
      req_prefix.prefix = route_t'(req_detect_port);
      req_exact = req_detect_equal;
      req_shorter = '0;
    end
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      live_now[k] = cam_valid[k] && req_usable[k];
      exact_now[k] = req_exact[k];
      shorter_now[k] = req_shorter[k];
      len_now[k] = req_len[k];
      if (last_set_valid && last_set_index == IW'(k)) begin
        live_now[k] = 1'b1;
        exact_now[k] = last_set_prefix == req_prefix;
        shorter_now[k] = last_set_prefix.len < req_prefix.len &&
            prefix_match(req_prefix.prefix, last_set_prefix);
        len_now[k] = last_set_prefix.len;
      end
      exact_now[k] &= live_now[k];
      shorter_now[k] &= live_now[k];
    end
  end

  // Longest shorter entry, lowest first on a tie.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      parent_onehot[k] = shorter_now[k];
      for (int j = 0; j < NSAQ; j++) begin
        if (j < k && shorter_now[j] && len_now[j] >= len_now[k]) parent_onehot[k] = 1'b0;
        if (j > k && shorter_now[j] && len_now[j] > len_now[k]) parent_onehot[k] = 1'b0;
      end
    end
    parent_q = iq_t'(req_prefix.prefix[TURN_W-1:0]);
    for (int k = 0; k < NSAQ; k++) begin
      if (parent_onehot[k]) parent_q = iq_t'(IQ_SAQ_BASE + k);
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int k = NSAQ - 1; k >= 0; k--) begin
      if (!cam_valid[k]) begin
        free_found = 1'b1;
        free_slot  = IW'(k);
      end
    end
  end

  // RESERVE CHECK
  // Flow control may have raised its limit in each of the last two cycles by up to the window
  // of what it was shown, and those raises are not yet in the promised cells of the cycle
  // before. The reserve must fit beside each of the three, so a cell is never both promised
  // and reserved. Every term is registered, so the late promised cells stay off this path.
  assign window_need = (cell_cnt_t'(credit_window) < avail_shown) ?
      (CELL_CNT_W + 1)'(credit_window) + (CELL_CNT_W + 1)'(SAQ_BOUND_CELLS) :
      {1'b0, avail_shown} + (CELL_CNT_W + 1)'(SAQ_BOUND_CELLS);

  always_ff @(posedge clk) begin
    window_need_last   <= window_need;
    window_need_before <= window_need_last;
    promised_need_last <= {1'b0, promised_cells} + (CELL_CNT_W + 1)'(SAQ_BOUND_CELLS);
  end

  assign reserve_ok = {1'b0, avail_cells} >= window_need_last
      && {1'b0, avail_cells} >= window_need_before
      && {1'b0, avail_cells} >= promised_need_last;

  assign allocate = req_valid && iso_en && exact_now == '0 && free_found && reserve_ok;
  assign alloc_refused = req_valid && iso_en && exact_now == '0 && !(free_found && reserve_ok);
  assign refused_prefix = req_prefix;
  assign req_notified = notify_valid && notify_len_ok && notify_masked == req_prefix;

  assign cam_set_valid = allocate;
  assign cam_set_index = free_slot;
  assign cam_set_prefix = req_prefix;

  // MARKERS
  pc_marker #(
      .NQ       (NIQ),
      .SAQ_BASE (IQ_SAQ_BASE),
      .COUNT_W  (COUNT_W),
      .TAG_DELAY(0)
  ) u_marker (
      .clk          (clk),
      .rst          (flush),
      .enq_valid    (enq_valid),
      .enq_q        (enq_q),
      .cancel_valid (1'b0),
      .cancel_q     ('0),
      .cancel_behind('0),
      .deq_valid    (deq_valid),
      .deq_q        (deq_q),
      .drop_valid   (1'b0),
      .drop_q       ('0),
      .drop_all     (drop_all),
      .alloc_valid  (allocate),
      .alloc_index  (free_slot),
      .alloc_parent (parent_q),
      .base_parent  ('0),
      .entry_live   ('0),
      .entry        ('0),
      .blocked      (blocked)
  );

  // INTERNAL XOFF FLAGS
  always_ff @(posedge clk) begin
    if (flush) begin
      xoff <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        if (allocate && free_slot == IW'(k)) begin
          xoff[k] <= req_notified ? !notify_xon : req_from_notify;
        end else if (cam_valid[k] && (output_gone[saq_out[k]] || cam_fault[k])) begin
          xoff[k] <= 1'b0;
        end else if (notify_exact[k]) begin
          xoff[k] <= !notify_xon;
        end
      end
    end
  end

  // REFRESH PERIODS
  // The cycle count is kept plus one, so the tick takes one compare with the register port
  // and no subtraction. The count itself wraps at 16 bits.
  assign refresh_tick = refresh_cycles != '0 && refresh_ahead >= {1'b0, refresh_cycles};

  always_ff @(posedge clk) begin
    if (flush || refresh_tick) refresh_ahead <= 17'd1;
    else refresh_ahead <= {1'b0, refresh_ahead[15:0]} + 17'd1;
  end

  // LINK XOFF
  // Resent XOFFs keep a gap of CTRL_MIN_GAP cycles per entry. Entering Xoff opens the gap at
  // once, because the first XOFF is part of the round-trip budget. An entry that comes back
  // while its XON is still owed never left Xoff upstream, so its gap runs on.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      enter_xoff[k] = commit_hit[k] && !link_xoff[k]
          && (saq_cells[k] + cell_cnt_t'(enq_cells)) >= xoff_cells;
      xon_held[k] = xon_owed[k] && !(xoff_ack && send_xon && send_index == IW'(k));
      leave_xoff[k] = link_xoff[k] && !commit_hit[k] && saq_cells[k] <= xon_cells;
      resend[k] = link_xoff[k] && !leave_xoff[k]
          && (commit_hit[k] || (bound_refused && bound_index == IW'(k)));
      tick_resend[k] = !flush && link_xoff[k] && !leave_xoff[k];
      gap_open[k] = gap_count[k] == GAP_W'(CTRL_MIN_GAP);
    end
  end

  // The threshold compares with the register ports come late, so leaving Xoff is applied
  // last, over the state that every other event gives.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      link_xoff_next[k] = link_xoff[k];
      xoff_owed_next[k] = xoff_owed[k];
      xon_owed_next[k] = xon_owed[k];
      gap_next[k] = gap_count[k];
      if (xoff_ack && send_index == IW'(k)) begin
        if (send_xon) xon_owed_next[k] = 1'b0;
        else xoff_owed_next[k] = 1'b0;
      end
      if (enter_xoff[k]) begin
        link_xoff_next[k] = 1'b1;
        xoff_owed_next[k] = 1'b1;
        xon_owed_next[k]  = 1'b0;
        if (!xon_held[k]) begin
          gap_next[k] = GAP_W'(CTRL_MIN_GAP);
        end else if (!gap_open[k]) begin
          gap_next[k] = gap_count[k] + GAP_W'(1);
        end
      end else begin
        if (resend[k]) xoff_owed_next[k] = 1'b1;
        if (xoff_ack && !send_xon && send_index == IW'(k)) begin
          gap_next[k] = '0;
        end else if (!gap_open[k]) begin
          gap_next[k] = gap_count[k] + GAP_W'(1);
        end
      end

      // The gap also runs out of Xoff, and an XOFF taken as the entry leaves restarts it.
      if (leave_xoff[k]) begin
        link_xoff_next[k] = 1'b0;
        xoff_owed_next[k] = 1'b0;
        xon_owed_next[k]  = 1'b1;
      end
      if (flush) begin
        link_xoff_next[k] = 1'b0;
        xoff_owed_next[k] = 1'b0;
        xon_owed_next[k] = 1'b0;
        gap_next[k] = GAP_W'(CTRL_MIN_GAP);
      end
    end
  end

  // The refresh tick comes late from its compare with the register port, so every outcome
  // is formed without it and with it, and the tick only selects.
  assign xoff_owed_ticked = xoff_owed_next | tick_resend;

  always_ff @(posedge clk) begin
    link_xoff <= link_xoff_next;
    xoff_owed <= refresh_tick ? xoff_owed_ticked : xoff_owed_next;
    xon_owed  <= xon_owed_next;
    gap_count <= gap_next;
  end

  // The word to send is chosen from the next state and registered, so the request and its
  // prefix leave the unit from flops. An XON goes first, lowest entry first. An XON also waits
  // for the gap, because its entry can come back to IN_XOFF while the request names it, and the
  // XOFF that takes its place must be free to go before the request is acknowledged.
  typedef struct packed {
    logic found;
    logic xon;
    logic [IW-1:0] index;
    logic [NSAQ-1:0] onehot;
  } word_t;

  function automatic word_t pick_word(input logic [NSAQ-1:0] xoff_ready,
                                      input logic [NSAQ-1:0] xon_ready);
    word_t word;
    logic [NSAQ-1:0] ready;
    logic [NSAQ-1:0] ready_below;  // a ready entry below this one
    word.xon = xon_ready != '0;
    ready = word.xon ? xon_ready : xoff_ready;
    word.found = word.xon || xoff_ready != '0;
    ready_below[0] = 1'b0;
    for (int k = 1; k < NSAQ; k++) ready_below[k] = ready_below[k-1] || ready[k-1];
    word.onehot = ready & ~ready_below;
    if (!word.found) word.onehot[0] = 1'b1;
    word.index = '0;
    for (int k = 0; k < NSAQ; k++) begin
      if (word.onehot[k]) word.index |= IW'(k);
    end
    return word;
  endfunction

  logic [NSAQ-1:0] gap_full_next;
  word_t word_plain;
  word_t word_ticked;
  word_t word_next;
  prefix_t word_prefix_next;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) gap_full_next[k] = gap_next[k] == GAP_W'(CTRL_MIN_GAP);
    word_plain = pick_word(xoff_owed_next & gap_full_next, xon_owed_next & gap_full_next);
    word_ticked = pick_word(xoff_owed_ticked & gap_full_next, xon_owed_next & gap_full_next);
    word_next = refresh_tick ? word_ticked : word_plain;
    send_found_next = word_next.found;
    send_xon_next = word_next.xon;
    send_index_next = word_next.index;
    send_onehot_next = word_next.onehot;
    word_prefix_next = '0;
    for (int k = 0; k < NSAQ; k++) begin
      link_prefix_next[k] = (cam_set_valid && cam_set_index == IW'(k)) ? cam_set_prefix :
          link_prefix[k];
      word_prefix_next |= send_onehot_next[k] ? link_prefix_next[k] : '0;
    end
  end

  always_ff @(posedge clk) begin
    send_found  <= send_found_next;
    send_xon    <= send_xon_next;
    send_index  <= send_index_next;
    xoff_prefix <= word_prefix_next;
  end

  assign xoff_req = send_found;
  assign xoff_xon = send_xon;

  // RELEASE
  // One entry is freed per cycle, lowest first. A commit or an internal XOFF for it keeps it.
  always_comb begin
    cam_free_valid = 1'b0;
    cam_free_index = '0;
    for (int k = NSAQ - 1; k >= 0; k--) begin
      release_ok[k] = cam_valid[k] && saq_empty[k] && !commit_hit[k] && !lookup_hold[k]
          && !blocked[k] && !xoff[k]
          && !link_xoff[k] && !xon_owed[k] && !xoff_owed[k]
          && !(notify_exact[k] && !notify_xon);
      if (release_ok[k]) begin
        cam_free_valid = 1'b1;
        cam_free_index = IW'(k);
      end
    end
  end

endmodule
