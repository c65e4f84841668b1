// Isolation queue control of one output port.
module pc_outq_iso
  import pc_pkg::*;
#(
    parameter int NROUTE = NOQ,
    parameter int COUNT_W = 8,  // packets per queue, modulo
    localparam int IW = $clog2(NSAQ),
    localparam int OVF_W = $clog2(NOVF),
    localparam int AGE_W = 2
) (
    input logic clk,
    input logic rst,
    input logic iso_en,
    input logic [15:0] refresh_cycles,

    // LINK XOFF AND XON
    input logic cw_valid,
    input cw_type_e cw_type,
    input logic [BODY_PLEN_LSB+PLEN_TURNS_W-1:0] cw_body,

    // QUEUE EVENTS
    input logic grant_valid,
    input oq_t grant_q,
    input logic deq_valid,
    input oq_t deq_q,
    input logic drop_valid,  // a packet purged by a flush or absorbed after it
    input oq_t drop_q,
    input logic cancel_valid,  // a cancelled grant arrived
    input oq_t cancel_q,
    input logic [COUNT_W-1:0] cancel_behind,  // later grants into its queue not yet arrived
    input logic [NOQ-1:0] queue_empty,  // no cells granted and not yet freed
    input logic [NSAQ-1:0] notify_busy,  // an XON is still owed for the entry

    // CAM
    output logic cam_set_valid,
    output logic [IW-1:0] cam_set_index,
    output prefix_t cam_set_prefix,
    output logic cam_free_valid,
    output logic [IW-1:0] cam_free_index,
    input logic [NSAQ-1:0] cam_valid,
    input prefix_t [NSAQ-1:0] cam_entry,
    input prefix_t [NSAQ-1:0] cam_entry_q,  // flops equal to cam_entry while an entry is live
    input logic [NSAQ-1:0] cam_lost,  // both copies failed
    output logic cam_change,
    output logic [NSAQ-1:0] xoff,

    // OVERFLOW TABLE
    output logic [NOVF-1:0] ovf_valid,
    output prefix_t [NOVF-1:0] ovf_entry,  // from a copy with good parity
    output logic ovf_repair_valid,  // one copy rewritten from the other
    output logic [OVF_W-1:0] ovf_repair_index,
    output logic [NOVF-1:0] ovf_lost,  // both copies failed, entry retired

    // HEAD STATE
    input route_t [NROUTE-1:0] head_route,
    output logic [NROUTE-1:0] held,
    output logic [NOQ-1:0] blocked,
    output logic overflow_refused  // an Xoff went to the overflow table or was lost
);

  // Xoff words decoded
  prefix_t word_prefix;  // the word on the ports, a cycle ahead of its decision
  logic xoff_event;
  logic xon_event;
  prefix_t event_prefix;
  logic event_parity;
  logic event_len_ok;

  // CAM entry state
  logic [AGE_W-1:0] xoff_age[NSAQ];
  logic [NSAQ-1:0] cam_live;
  logic [NSAQ-1:0] marker_blocked;
  prefix_t [NSAQ-1:0] marker_entry;

  // Overflow table, two copies of every prefix
  typedef struct packed {
    logic parity;
    prefix_t prefix;
  } copy_t;

  copy_t [1:0][NOVF-1:0] ovf_copy_q;  // testbenches flip bits here
  logic [1:0][NOVF-1:0] ovf_copy_bad;
  logic [NOVF-1:0] ovf_differ;  // both parities pass and the copies disagree
  logic [NOVF-1:0] ovf_live;
  logic [NOVF-1:0] ovf_one_bad;
  logic [NOVF-1:0] ovf_fix_first_q;  // first copy rewritten from the second in this cycle
  logic [NOVF-1:0] ovf_fix_second_q;
  copy_t ovf_source_q;  // good copy of the entry chosen for repair, as it was checked
  logic [NOVF-1:0] ovf_source_changed;
  logic [AGE_W-1:0] ovf_age[NOVF];
  logic hold_all;

  logic [15:0] refresh_count;
  logic refresh_tick;

  logic [NSAQ-1:0] cam_exact;
  logic [NOVF-1:0] ovf_exact;
  logic [NSAQ-1:0] cam_match_q;  // matches of the word, from the CAM a cycle before its decision
  logic [NOVF-1:0] ovf_match_q;
  logic repeat_q;  // the word repeats the prefix decided a cycle before it
  logic [IW-1:0] set_index_q;
  logic fill_done;  // an overflow entry was written at the end of last cycle
  logic [OVF_W-1:0] fill_slot_q;
  logic cam_hit;
  logic ovf_hit;
  logic cam_free_found;
  logic [IW-1:0] cam_free_slot;
  logic ovf_free_found;
  logic [OVF_W-1:0] ovf_free_slot;
  logic allocate;
  logic ovf_moved;  // the Xoff of an overflow entry took a CAM entry
  logic ovf_fill;
  logic ovf_none;
  logic [NSAQ-1:0] release_ok;
  logic release_wait;  // a release decided last cycle takes effect in this one
  logic [IW-1:0] release_index;
  logic set_done;  // an entry was written at the end of last cycle
  logic [NOVF-1:0] ovf_expire;
  logic ovf_freed;
  logic [NROUTE-1:0] held_next;

  // XOFF AND XON DECODE
  always_ff @(posedge clk) begin
    if (rst) begin
      xoff_event <= 1'b0;
      xon_event  <= 1'b0;
    end else begin
      xoff_event <= cw_valid && (cw_type == CW_XOFF);
      xon_event  <= cw_valid && (cw_type == CW_XON);
    end
  end

  assign word_prefix.len = cw_body[BODY_PLEN_LSB+:PLEN_TURNS_W];
  assign word_prefix.prefix = cw_body[BODY_PREFIX_LSB+:ROUTE_W] & prefix_mask(word_prefix.len);

  always_ff @(posedge clk) begin
    event_prefix <= word_prefix;
    event_parity <= ^word_prefix;
    event_len_ok <= (word_prefix.len != '0) && (word_prefix.len <= turns_t'(NTURN));
  end

  // OVERFLOW COPIES
  // One failing copy is chosen per cycle, lowest entry first, and reported at once. It is
  // rewritten in the next cycle from a registered choice and a registered copy of the good one,
  // and the entry is left out of that cycle's choice. An entry whose two copies both fail, or
  // disagree with good parity, is retired at once, and its Xoff is given up.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < NOVF; i++) begin
        ovf_copy_bad[c][i] = (^ovf_copy_q[c][i].prefix) != ovf_copy_q[c][i].parity;
      end
    end
    ovf_repair_valid = 1'b0;
    ovf_repair_index = '0;
    for (int i = NOVF - 1; i >= 0; i--) begin
      ovf_entry[i] = ovf_copy_bad[0][i] ? ovf_copy_q[1][i].prefix : ovf_copy_q[0][i].prefix;
      ovf_differ[i] = !ovf_copy_bad[0][i] && !ovf_copy_bad[1][i]
          && (ovf_copy_q[0][i] != ovf_copy_q[1][i]);
      ovf_source_changed[i] = (ovf_fix_first_q[i] && (ovf_copy_q[1][i] != ovf_source_q))
          || (ovf_fix_second_q[i] && (ovf_copy_q[0][i] != ovf_source_q));
      ovf_lost[i] = ovf_valid[i] && ((ovf_copy_bad[0][i] && ovf_copy_bad[1][i]) || ovf_differ[i]
          || ovf_source_changed[i]);
      ovf_live[i] = ovf_valid[i] && !ovf_lost[i];
      ovf_one_bad[i] = ovf_live[i] && (ovf_copy_bad[0][i] || ovf_copy_bad[1][i])
          && !ovf_fix_first_q[i] && !ovf_fix_second_q[i];
      if (ovf_one_bad[i]) begin
        ovf_repair_valid = 1'b1;
        ovf_repair_index = OVF_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ovf_fix_first_q  <= '0;
      ovf_fix_second_q <= '0;
    end else begin
      for (int i = 0; i < NOVF; i++) begin
        ovf_fix_first_q[i] <= ovf_repair_valid && (ovf_repair_index == OVF_W'(i))
            && ovf_copy_bad[0][i];
        ovf_fix_second_q[i] <= ovf_repair_valid && (ovf_repair_index == OVF_W'(i))
            && !ovf_copy_bad[0][i];
      end
    end
  end

  // The good copy is chosen per entry and then by the one-hot repair choice, so the parity
  // checks and the choice run side by side.
  copy_t ovf_source;

  always_comb begin
    logic lower_bad;
    lower_bad  = 1'b0;
    ovf_source = '0;
    for (int i = 0; i < NOVF; i++) begin
      if (ovf_one_bad[i] && !lower_bad) begin
        ovf_source = ovf_copy_bad[0][i] ? ovf_copy_q[1][i] : ovf_copy_q[0][i];
      end
      lower_bad |= ovf_one_bad[i];
    end
  end

  always_ff @(posedge clk) begin
    ovf_source_q <= ovf_source;
  end

  // MATCHES A CYCLE AHEAD
  // The word on the ports is compared with the CAM and both overflow copies in the cycle before
  // its decision. A copy equal to the word with the word's parity has good parity, so no parity
  // tree lies on this path. The decision then takes these matches and corrects them for the
  // entry that the word before may have written at the end of that cycle.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      cam_match_q[k] <= cam_live[k] && (cam_entry[k] == word_prefix);
    end
    for (int i = 0; i < NOVF; i++) begin
      ovf_match_q[i] <= (ovf_copy_q[0][i] == {^word_prefix, word_prefix})
          || (ovf_copy_q[1][i] == {^word_prefix, word_prefix});
    end
    repeat_q <= word_prefix == event_prefix;
    set_index_q <= cam_set_index;
    fill_slot_q <= ovf_free_slot;
  end

  always_ff @(posedge clk) begin
    if (rst) fill_done <= 1'b0;
    else fill_done <= ovf_fill;
  end

  // EXACT MATCHES AND FREE SLOTS
  // A copy that fails in the decision cycle is seen by the decision from the next cycle.
  assign cam_live = cam_valid & ~cam_lost;

  always_comb begin
    cam_hit = 1'b0;
    cam_free_found = 1'b0;
    cam_free_slot = '0;
    for (int k = 0; k < NSAQ; k++) begin
      cam_exact[k] = (set_done && (set_index_q == IW'(k))) ? repeat_q
          : (cam_valid[k] && cam_match_q[k]);
      cam_hit |= cam_exact[k];
      if (!cam_valid[k] && !notify_busy[k] && !cam_free_found) begin
        cam_free_found = 1'b1;
        cam_free_slot  = IW'(k);
      end
    end
  end

  always_comb begin
    ovf_hit = 1'b0;
    ovf_free_found = 1'b0;
    ovf_free_slot = '0;
    for (int i = 0; i < NOVF; i++) begin
      ovf_exact[i] = ovf_valid[i] && ((fill_done && (fill_slot_q == OVF_W'(i))) ? repeat_q
          : ovf_match_q[i]);
      ovf_hit |= ovf_exact[i];
      if (!ovf_valid[i] && !ovf_free_found) begin
        ovf_free_found = 1'b1;
        ovf_free_slot  = OVF_W'(i);
      end
    end
  end

  // ALLOCATION
  // An Xoff without a CAM entry takes a free entry, also when an overflow entry holds its
  // prefix, which then frees. Otherwise an unmatched Xoff takes an overflow entry, else it holds
  // every queue. An entry freed by a release in this cycle is not yet free.
  assign allocate = xoff_event && event_len_ok && !cam_hit && iso_en && cam_free_found;
  assign ovf_moved = allocate && ovf_hit;
  assign ovf_fill = xoff_event && event_len_ok && !cam_hit && !ovf_hit && !allocate
      && ovf_free_found;
  assign ovf_none = xoff_event && event_len_ok && !cam_hit && !ovf_hit && !allocate
      && !ovf_free_found;
  assign overflow_refused = ovf_fill || ovf_none;

  assign cam_set_valid = allocate;
  assign cam_set_index = cam_free_slot;
  assign cam_set_prefix = event_prefix;

  // RELEASE
  // A release is decided from registers and shown to the allocator as a CAM change in the
  // next cycle. The entry is freed at the end of that cycle if it still qualifies then and no
  // grant into it arrives in that cycle. The allocator withdraws against the change flag only
  // from the cycle after, so such a grant is possible and keeps the entry. A grant in the
  // decision cycle has made the queue busy, and an Xoff on the entry in either cycle keeps it.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      release_ok[k] = cam_valid[k] && !xoff[k] && !marker_blocked[k] && queue_empty[k+1]
          && !(xoff_event && cam_exact[k]) && !notify_busy[k];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      release_wait <= 1'b0;
    end else begin
      release_wait <= 1'b0;
      if (!release_wait) begin
        for (int k = NSAQ - 1; k >= 0; k--) begin
          if (release_ok[k]) begin
            release_wait <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!release_wait) begin
      for (int k = NSAQ - 1; k >= 0; k--) begin
        if (release_ok[k]) release_index <= IW'(k);
      end
    end
  end

  assign cam_free_valid = release_wait && release_ok[release_index]
      && !(grant_valid && (grant_q == oq_t'(release_index) + oq_t'(1)));
  assign cam_free_index = release_index;

  // An allocation writes its entry at the end of the cycle that takes the XOFF. The allocator
  // decides its grants on the flag of the cycle before, so the flag is raised for every XOFF
  // taken, which may allocate, and again in the cycle after a write, for the allocator's copy
  // of the CAM. No grant is then made in the cycle in which a new entry first shows.
  always_ff @(posedge clk) begin
    if (rst) set_done <= 1'b0;
    else set_done <= cam_set_valid;
  end

  assign cam_change = release_wait || set_done || xoff_event;

  // REFRESH PERIODS
  // The tick is compared on the next count and registered, because the period comes from a
  // register block port late in the cycle. A new period therefore applies a cycle later.
  logic [15:0] refresh_count_next;

  assign refresh_count_next = (rst || refresh_tick) ? '0 : refresh_count + 16'd1;

  always_ff @(posedge clk) begin
    refresh_count <= refresh_count_next;
    refresh_tick  <= (refresh_cycles != '0) && (refresh_count_next >= refresh_cycles - 16'd1);
  end

  // ENTRY XOFF STATE
  // Ageing clears an Xoff at the third refresh tick without a matching XOFF.
  always_ff @(posedge clk) begin
    if (rst) begin
      xoff <= '0;
      for (int k = 0; k < NSAQ; k++) xoff_age[k] <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        if (allocate && (cam_free_slot == IW'(k))) begin
          xoff[k] <= 1'b1;
          xoff_age[k] <= '0;
        end else if (cam_lost[k]) begin
          xoff[k] <= 1'b0;
          xoff_age[k] <= '0;
        end else if (xoff_event && cam_exact[k]) begin
          xoff[k] <= 1'b1;
          xoff_age[k] <= '0;
        end else if (xon_event && cam_exact[k]) begin
          xoff[k] <= 1'b0;
          xoff_age[k] <= '0;
        end else if (refresh_tick && xoff[k]) begin
          if (xoff_age[k] == AGE_W'(2)) begin
            xoff[k] <= 1'b0;
            xoff_age[k] <= '0;
          end else begin
            xoff_age[k] <= xoff_age[k] + AGE_W'(1);
          end
        end
      end
    end
  end

  // OVERFLOW TABLE
  always_comb begin
    for (int i = 0; i < NOVF; i++) begin
      ovf_expire[i] = ovf_live[i] && refresh_tick && (ovf_age[i] == AGE_W'(2))
          && !(xoff_event && ovf_exact[i]);
    end
  end

  assign ovf_freed = (xon_event && ovf_hit) || ovf_moved || (|ovf_expire) || (|ovf_lost);

  always_ff @(posedge clk) begin
    if (rst) begin
      ovf_valid <= '0;
      hold_all  <= 1'b0;
      for (int i = 0; i < NOVF; i++) ovf_age[i] <= '0;
    end else begin
      for (int i = 0; i < NOVF; i++) begin
        if (ovf_fill && (ovf_free_slot == OVF_W'(i))) begin
          ovf_valid[i] <= 1'b1;
          ovf_age[i]   <= '0;
        end else if (ovf_lost[i]) begin
          ovf_valid[i] <= 1'b0;
        end else if (ovf_moved && ovf_exact[i]) begin
          ovf_valid[i] <= 1'b0;
        end else if (xoff_event && ovf_exact[i]) begin
          ovf_age[i] <= '0;
        end else if (xon_event && ovf_exact[i]) begin
          ovf_valid[i] <= 1'b0;
        end else if (ovf_expire[i]) begin
          ovf_valid[i] <= 1'b0;
        end else if (refresh_tick && ovf_valid[i]) begin
          ovf_age[i] <= ovf_age[i] + AGE_W'(1);
        end
      end
      if (ovf_none) hold_all <= 1'b1;
      else if (ovf_freed) hold_all <= 1'b0;
    end
  end

  // Copy writes
  always_ff @(posedge clk) begin
    for (int i = 0; i < NOVF; i++) begin
      if (ovf_fix_first_q[i]) ovf_copy_q[0][i] <= ovf_source_q;
      if (ovf_fix_second_q[i]) ovf_copy_q[1][i] <= ovf_source_q;
      if (ovf_fill && (ovf_free_slot == OVF_W'(i))) begin
        ovf_copy_q[0][i] <= '{parity: event_parity, prefix: event_prefix};
        ovf_copy_q[1][i] <= '{parity: event_parity, prefix: event_prefix};
      end
    end
  end

  // MARKERS
  // The parent is found from the CAM registers in the cycle after the allocation and the tag is
  // taken in the cycle after that. The allocator makes no grant into this port in those two
  // cycles, and every grant made before them is already counted. A cancelled grant is taken out
  // of the counts instead of being dequeued, because older packets of its queue may still wait.
  // A free entry shows the prefix of this cycle's XOFF, which an allocation writes into it,
  // because the marker compares the new prefix with the other entries in the allocation cycle.
  // The other entries come from flops rather than through the parity check of the copies, and
  // the marker reads them only while they are live.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) marker_entry[k] = cam_valid[k] ? cam_entry_q[k] : event_prefix;
  end

  pc_marker #(
      .NQ          (NOQ),
      .SAQ_BASE    (1),
      .COUNT_W     (COUNT_W),
      .TAG_DELAY   (2),
      .HOLD_REACHED(1'b0)
  ) u_marker (
      .clk          (clk),
      .rst          (rst),
      .enq_valid    (grant_valid),
      .enq_q        (grant_q),
      .cancel_valid (cancel_valid),
      .cancel_q     (cancel_q),
      .cancel_behind(cancel_behind),
      .deq_valid    (deq_valid),
      .deq_q        (deq_q),
      .drop_valid   (drop_valid),
      .drop_q       (drop_q),
      .drop_all     (1'b0),
      .alloc_valid  (allocate),
      .alloc_index  (cam_free_slot),
      .alloc_parent ('0),
      .base_parent  ('0),
      .entry_live   (cam_live),
      .entry        (marker_entry),
      .blocked      (marker_blocked)
  );

  // HEAD HOLD
  always_comb begin
    for (int q = 0; q < NROUTE; q++) begin
      held_next[q] = hold_all;
      for (int k = 0; k < NSAQ; k++) begin
        held_next[q] |= cam_live[k] && xoff[k] && prefix_match(head_route[q], cam_entry_q[k]);
      end
      for (int i = 0; i < NOVF; i++) begin
        held_next[q] |= ovf_live[i] && prefix_match(head_route[q], ovf_entry[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) held <= '0;
    else held <= held_next;
  end

  assign blocked = {marker_blocked, 1'b0};

endmodule
