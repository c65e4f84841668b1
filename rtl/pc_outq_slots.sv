// Start slots between the dequeue and the word stream of one output port.
module pc_outq_slots
  import pc_pkg::*;
#(
    parameter  int NSLOT    = 2,  // packets dequeued and not yet started
    localparam int CELL_W   = $clog2(OUT_CELLS),
    localparam int ROOM_W   = REPLAY_W + 1,
    localparam int RECORD_W = ROUTE_W + FSEQ_W  // route, then flow sequence
) (
    input logic clk,
    input logic stream_rst,
    input logic flush_now,

    // DEQUEUE
    input logic deq_valid,
    input oq_t deq_q,
    input logic [CELL_W-1:0] deq_cell,
    input header_t deq_hdr,
    input logic sel_discard,
    input logic sel_hol,
    input logic sel_fenced,
    output logic slot_free,

    // HOLD AND TIMEOUT
    input logic [NSLOT-1:0] slot_held,
    input logic [NOQ-1:0] hol_expired,
    output route_t [NSLOT-1:0] slot_route,  // as held from the next cycle
    output logic [NOQ-1:0] in_slot,  // the head of the queue waits here
    output logic slot_expire,

    // READ START
    input logic rd_start_ready,
    output logic rd_start,
    output logic [CELL_W-1:0] rd_cell,
    output plen_t rd_len,
    output logic rd_discard,
    output logic discard_hol,
    output logic discard_fenced,
    output oq_t discard_q,
    output logic [RECORD_W-1:0] discard_record,

    // HEADER LOAD
    input plen_t words_left,
    input logic out_valid,
    input logic out_sop,
    input logic out_free,
    input pkt_cells_t out_cells,
    input logic sinking,
    output logic header_load,
    output header_t load_hdr,
    output oq_t load_q,
    output logic sink_load,
    output plen_t entry_len,  // next header to load
    output logic [RECORD_W-1:0] entry_record,
    output oq_t entry_q,

    // ROOM AND LOOKAHEAD
    output cred_t pending_cells,
    output logic [ROOM_W-1:0] pending_words,
    output logic [ROOM_W-1:0] words_ahead,

    // FLUSH
    output logic [NSLOT-1:0] slot_lost,
    output oq_t [NSLOT-1:0] slot_lost_q,
    output logic [NSLOT-1:0][RECORD_W-1:0] slot_lost_record
);

  // START SLOTS
  // Dequeued packets wait here for their read start and their header load, both in order.
  // A packet that times out in a slot is dropped there. If its read has started, its rows are
  // read and thrown away, which frees its cells in the usual order.
  typedef struct packed {
    logic [CELL_W-1:0] first;  // first cell, which names the packet
    oq_t q;
    header_t hdr;
  } slot_t;

  slot_t [NSLOT-1:0] slot;
  logic [NSLOT-1:0] slot_valid;
  logic [NSLOT-1:0] slot_discard;
  logic [NSLOT-1:0] slot_drop;  // timed out after the dequeue
  logic [NSLOT-1:0] slot_hol;
  logic [NSLOT-1:0] slot_fenced;  // discarded because the port was fenced
  logic [NSLOT-1:0] slot_started;
  logic [NSLOT-1:0] slot_hdr_sent;
  logic [NSLOT-1:0] slot_gone;
  logic [NSLOT-1:0] slot_waiting;  // header still to load
  logic [NSLOT-1:0] slot_done;
  logic slot_old;  // the older valid slot
  logic slot_new;
  logic slot_write;
  logic start_slot;
  logic start_valid;
  logic head_slot;  // next header to load
  logic head_slot_valid;
  logic header_from_deq;
  logic header_from_slot;
  slot_t start_entry;
  header_t entry_hdr;
  logic entry_expired;

  assign slot_new = !slot_old;
  assign slot_gone = slot_discard | slot_drop;
  assign slot_waiting = slot_valid & ~slot_hdr_sent;
  assign slot_write = slot_valid[slot_old] ? slot_new : slot_old;
  assign slot_free = !slot_valid[slot_old] || !slot_valid[slot_new];

  always_comb begin
    start_slot = slot_old;
    if (slot_valid[slot_old] && slot_started[slot_old]) start_slot = slot_new;
    start_valid = slot_valid[start_slot] && !slot_started[start_slot];
    head_slot   = slot_old;
    if (slot_valid[slot_old] && slot_hdr_sent[slot_old]) head_slot = slot_new;
    head_slot_valid = slot_waiting[head_slot];
    start_entry = slot[start_slot];
    entry_hdr = slot[head_slot].hdr;
    entry_q = slot[head_slot].q;
  end

  // Queue numbers past NOQ - 1 read as not expired, so that the netlist and the simulation agree.
  always_comb begin
    entry_expired = 1'b0;
    for (int q = 0; q < NOQ; q++) begin
      if (entry_q == oq_t'(q)) entry_expired = hol_expired[q];
    end
  end

  // READ START
  assign rd_start = start_valid && rd_start_ready && !flush_now;
  assign rd_cell = start_entry.first;
  assign rd_len = start_entry.hdr.len;
  assign rd_discard = rd_start && slot_gone[start_slot];
  assign discard_hol = slot_hol[start_slot];
  assign discard_fenced = slot_fenced[start_slot];
  assign discard_q = start_entry.q;
  assign discard_record = {start_entry.hdr.route, start_entry.hdr.fseq};

  // HEADER LOAD
  assign header_from_deq = deq_valid && !sel_discard && (slot_waiting == '0) && (words_left == '0)
      && out_free && !sinking;
  assign header_from_slot = head_slot_valid && !slot_gone[head_slot] && (words_left == '0)
      && out_free && !slot_held[head_slot] && !flush_now && !sinking;
  assign header_load = header_from_deq || header_from_slot;
  assign sink_load = head_slot_valid && slot_drop[head_slot] && !slot_discard[head_slot]
      && slot_started[head_slot] && (words_left == '0) && !sinking && !flush_now;
  assign entry_len = entry_hdr.len;
  assign entry_record = {entry_hdr.route, entry_hdr.fseq};
  assign load_hdr = header_from_deq ? deq_hdr : entry_hdr;
  assign load_q = header_from_deq ? deq_q : entry_q;
  assign slot_expire = head_slot_valid && !slot_gone[head_slot] && entry_expired
      && !header_from_slot && !flush_now;

  // SLOT STATE
  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_done[s] = slot_valid[s] && ((rd_start && (start_slot == 1'(s)) && slot_gone[s])
          || ((slot_started[s] || (rd_start && (start_slot == 1'(s)))) && (slot_hdr_sent[s]
          || ((header_from_slot || sink_load) && (head_slot == 1'(s))))));
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      slot_valid <= '0;
      slot_old   <= 1'b0;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (deq_valid && (slot_write == 1'(s))) slot_valid[s] <= 1'b1;
        else if (slot_done[s]) slot_valid[s] <= 1'b0;
      end
      if (slot_done[slot_old] && (slot_valid[slot_new] || deq_valid)) slot_old <= slot_new;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLOT; s++) begin
      if (deq_valid && (slot_write == 1'(s))) begin
        slot[s] <= '{first: deq_cell, q: deq_q, hdr: deq_hdr};
        slot_discard[s] <= sel_discard;
        slot_drop[s] <= 1'b0;
        slot_hol[s] <= sel_hol;
        slot_fenced[s] <= sel_fenced;
        slot_started[s] <= 1'b0;
        slot_hdr_sent[s] <= header_from_deq;
      end else begin
        if (rd_start && (start_slot == 1'(s))) slot_started[s] <= 1'b1;
        if ((header_from_slot || sink_load) && (head_slot == 1'(s))) slot_hdr_sent[s] <= 1'b1;
        if (slot_expire && (head_slot == 1'(s))) begin
          slot_drop[s] <= 1'b1;
          slot_hol[s]  <= 1'b1;
        end
      end
    end
  end

  // The hold state of a slot is computed from the route it will hold in the next cycle, so it
  // is valid from the cycle after the dequeue.
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot_route
    logic loading;

    assign loading = deq_valid && (slot_write == 1'(s));
    assign slot_route[s] = loading ? deq_hdr.route : slot[s].hdr.route;
  end

  // ROOM AND LOOKAHEAD
  // The cells and words of the slots still waiting for their header are counted from the
  // next state of the slots and registered, so that the room arithmetic of the pick starts
  // from flops rather than from the slot state.
  localparam int WAIT_CELLS_W = $clog2(NSLOT * MAX_PKT_CELLS + 1);

  logic [WAIT_CELLS_W-1:0] waiting_cells;
  logic [ROOM_W-1:0] waiting_words;
  logic [WAIT_CELLS_W-1:0] waiting_cells_next;
  logic [ROOM_W-1:0] waiting_words_next;

  always_comb begin
    waiting_cells_next = '0;
    waiting_words_next = '0;
    for (int s = 0; s < NSLOT; s++) begin
      logic waits;
      plen_t len;
      if (deq_valid && (slot_write == 1'(s))) begin
        waits = !header_from_deq && !sel_discard;
        len = deq_hdr.len;
      end else begin
        waits = slot_valid[s] && !slot_done[s] && !slot_hdr_sent[s] && !slot_gone[s]
            && !((header_from_slot || sink_load || slot_expire) && (head_slot == 1'(s)));
        len = slot[s].hdr.len;
      end
      if (waits) begin
        waiting_cells_next = waiting_cells_next + WAIT_CELLS_W'(cells_of(len));
        waiting_words_next = waiting_words_next + ROOM_W'(len) + ROOM_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      waiting_cells <= '0;
      waiting_words <= '0;
    end else begin
      waiting_cells <= waiting_cells_next;
      waiting_words <= waiting_words_next;
    end
  end

  always_comb begin
    pending_cells = (out_valid && out_sop) ? cred_t'(out_cells) + cred_t'(waiting_cells)
        : cred_t'(waiting_cells);
    pending_words = (out_valid && out_sop) ? ROOM_W'(words_left) + ROOM_W'(1) + waiting_words
        : waiting_words;
    words_ahead = ROOM_W'(words_left) + waiting_words;
  end

  // QUEUE HEADS IN A SLOT
  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      in_slot[q] = 1'b0;
      for (int s = 0; s < NSLOT; s++) begin
        in_slot[q] |= slot_waiting[s] && !slot_gone[s] && (slot[s].q == oq_t'(q));
      end
    end
  end

  // FLUSH
  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_lost[s] = slot_waiting[s];
      slot_lost_q[s] = slot[s].q;
      slot_lost_record[s] = {slot[s].hdr.route, slot[s].hdr.fseq};
    end
  end

endmodule
