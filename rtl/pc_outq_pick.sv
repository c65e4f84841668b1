// Head select and dequeue of the output queues of one port.
module pc_outq_pick
  import pc_pkg::*;
#(
    localparam int ROOM_W = REPLAY_W + 1
) (
    input logic clk,
    input logic unit_rst,
    input logic stream_rst,
    input logic flush_now,
    input logic fenced,

    // QUEUE HEADS
    input logic [NOQ-1:0] head_valid,
    input header_t [NOQ-1:0] head_hdr,
    input logic [NOQ-1:0] head_bad,
    input logic [NOQ-1:0] head_ended,  // trailer written
    input logic [NOQ-1:0] held,
    input logic [NOQ-1:0] blocked,
    output logic [NOQ-1:0] head_seen,

    // HEAD-OF-QUEUE TIMEOUT
    input logic [15:0] hol_timeout,
    output logic [NOQ-1:0] hol_expired,
    input logic [NOQ-1:0] in_slot,  // the head of the queue waits in a start slot
    input logic header_load,
    input oq_t load_q,
    input logic slot_expire,
    input oq_t expire_q,

    // ROOM AND LOOKAHEAD
    input cred_t pkt_room_cells,
    input logic [ROOM_W-1:0] pkt_room_words,
    input cred_t pending_cells,  // dequeued packets whose header the transmitter has not taken
    input logic [ROOM_W-1:0] pending_words,
    input logic [ROOM_W-1:0] words_ahead,
    input logic slot_free,
    input logic sinking,

    // DEQUEUE
    output logic deq_valid,
    output oq_t deq_q,
    output header_t deq_hdr,
    output logic sel_discard,
    output logic sel_hol,
    output logic sel_fenced
);

  localparam int LOOKAHEAD_WORDS = 4;
  localparam int ROOM_CELLS_W = 6;  // the room is counted up to 63 cells
  localparam cred_t ROOM_CELLS_MAX = cred_t'((1 << ROOM_CELLS_W) - 1);

  // HEAD-OF-QUEUE TIMERS
  logic [NOQ-1:0] hol_present;
  logic [NOQ-1:0] hol_restart;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      hol_present[q] = head_valid[q] || in_slot[q];
      hol_restart[q] = (deq_valid && (deq_q == oq_t'(q))) || (header_load && (load_q == oq_t'(q)))
          || (slot_expire && (expire_q == oq_t'(q))) || flush_now;
    end
  end

  pc_outq_hol #(
      .NQ(NOQ)
  ) u_hol (
      .clk    (clk),
      .rst    (unit_rst),
      .timeout(hol_timeout),
      .present(hol_present),
      .restart(hol_restart),
      .expired(hol_expired)
  );

  // HEAD SELECT
  // The hold state of a head is known from its second cycle. A new head is picked without it,
  // and the dequeue checks it and cancels a send that is held.
  logic [NOQ-1:0] fits;
  logic [NOQ-1:0] discard_ok;
  logic [NOQ-1:0] hol_discard;
  logic [NOQ-1:0] send_ok;
  logic pick_allowed;
  logic pick_valid;
  logic [NOQ-1:0] pick_onehot;
  oq_t pick_q;
  logic sel_valid;
  oq_t sel_q;
  logic [ROOM_CELLS_W-1:0] room_cells;
  logic [ROOM_W-1:0] room_words;

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      head_seen <= '0;
    end else begin
      for (int q = 0; q < NOQ; q++) begin
        head_seen[q] <= head_valid[q] && !(deq_valid && (deq_q == oq_t'(q)));
      end
    end
  end

  // ROOM LEFT AND LOOKAHEAD
  // Both are formed a cycle ahead and registered, so the pick starts from flops. The packet
  // selected in this cycle is charged at once, whether or not its dequeue goes ahead, so a
  // charge never lags. The transmitter's room and the words that the stream moves in this
  // cycle are seen a cycle late, which only holds a pick back.
  logic [ROOM_CELLS_W-1:0] room_near;
  logic [ROOM_CELLS_W-1:0] pending_near;
  logic [ROOM_CELLS_W+1:0] cells_pending;  // signed
  logic [ROOM_CELLS_W+1:0] cells_after[NOQ];  // signed, by the queue of the selected head
  logic [ROOM_W+1:0] words_pending;  // signed
  logic [ROOM_W+1:0] words_after[NOQ];  // signed
  logic [ROOM_CELLS_W+1:0] cells_left;
  logic [ROOM_W+1:0] words_left;
  logic [ROOM_W-1:0] sel_words;
  logic [ROOM_W:0] ahead_next;
  logic [ROOM_W:0] ahead_q;

  // The cell room is clamped at 63 cells. No more than three packets of eight cells are ever
  // pending, so a clamped room still fits every head and the clamp changes no decision, while
  // the arithmetic stays eight bits wide.
  assign room_near = (pkt_room_cells > ROOM_CELLS_MAX) ? '1 : pkt_room_cells[ROOM_CELLS_W-1:0];
  assign pending_near = (pending_cells > ROOM_CELLS_MAX) ? '1 : pending_cells[ROOM_CELLS_W-1:0];

  // The room left after each queue's head is formed beside the selection, which then only
  // picks one, and a negative result gives no room.
  assign sel_words = sel_valid ? ROOM_W'(deq_hdr.len) + ROOM_W'(1) : '0;
  assign cells_pending = {2'b0, room_near} - {2'b0, pending_near};
  assign words_pending = {2'b0, pkt_room_words} - {2'b0, pending_words};
  assign ahead_next = {1'b0, words_ahead} + {1'b0, sel_words};

  always_comb begin
    cells_left = cells_pending;
    words_left = words_pending;
    for (int q = 0; q < NOQ; q++) begin
      cells_after[q] = cells_pending - (ROOM_CELLS_W + 2)'(cells_of(head_hdr[q].len));
      words_after[q] = words_pending - (ROOM_W + 2)'(head_hdr[q].len) - (ROOM_W + 2)'(1);
      if (sel_valid && (sel_q == oq_t'(q))) begin
        cells_left = cells_after[q];
        words_left = words_after[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      room_cells <= '0;
      room_words <= '0;
      ahead_q <= '0;
    end else begin
      room_cells <= cells_left[ROOM_CELLS_W+1] ? '0 : cells_left[ROOM_CELLS_W-1:0];
      room_words <= words_left[ROOM_W+1] ? '0 : words_left[ROOM_W-1:0];
      ahead_q <= ahead_next;
    end
  end

  // A head that times out is discarded unless it can be sent in the same cycle.
  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      fits[q] = (ROOM_CELLS_W'(cells_of(head_hdr[q].len)) <= room_cells) &&
          (ROOM_W'(head_hdr[q].len) + ROOM_W'(1) <= room_words);
      send_ok[q] = head_valid[q] && !fenced && !(held[q] && head_seen[q]) && !blocked[q] && fits[q];
      hol_discard[q] = hol_expired[q] && !in_slot[q] && !send_ok[q];
      discard_ok[q] = head_valid[q] && head_seen[q] && head_ended[q]
          && ((head_bad[q] && !blocked[q]) || fenced || hol_discard[q]);
    end
  end

  // The pick runs a few words ahead of the word stream, enough to hide the dequeue and the
  // read start, and no further, so that a packet rarely waits long after its dequeue.
  // The registered count may still hold the word that the stream moved last cycle, so it is
  // compared with one word more.
  assign pick_allowed = !sel_valid && slot_free && (ahead_q <= (ROOM_W + 1)'(LOOKAHEAD_WORDS + 1))
      && !sinking && !flush_now;

  pc_rr_arb #(
      .N(NOQ)
  ) u_pick (
      .clk        (clk),
      .rst_n      (!unit_rst),
      .request    ((discard_ok | send_ok) & {NOQ{pick_allowed}}),
      .advance    (pick_valid),
      .grant_valid(pick_valid),
      .grant      (pick_onehot),
      .grant_index(pick_q)
  );

  always_ff @(posedge clk) begin
    if (stream_rst) sel_valid <= 1'b0;
    else sel_valid <= pick_valid;
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      sel_q <= pick_q;
      sel_discard <= |(discard_ok & pick_onehot);
      sel_hol <= |(hol_discard & pick_onehot & ~(head_bad & ~blocked)) && !fenced;
      sel_fenced <= |(discard_ok & pick_onehot) && fenced;
    end
  end

  // DEQUEUE
  logic sel_held;
  logic sel_blocked;
  logic sel_cancel;

  always_comb begin
    sel_held = 1'b0;
    sel_blocked = 1'b0;
    deq_hdr = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (sel_q == oq_t'(q)) begin
        sel_held = held[q];
        sel_blocked = blocked[q];
        deq_hdr = head_hdr[q];
      end
    end
  end

  assign sel_cancel = !sel_discard && (sel_held || sel_blocked || fenced);
  assign deq_valid = sel_valid && !sel_cancel && !flush_now;
  assign deq_q = sel_q;

endmodule
