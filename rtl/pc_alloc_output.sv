// Output side of the allocator: CAM lookup, admission and the input pick.
module pc_alloc_output
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // REQUESTS FROM EVERY INPUT
    input logic [NPORT-1:0] request_valid,
    input logic [NPORT-1:0][NPORT-1:0] request_out,  // [input], one-hot output
    input route_t [NPORT-1:0] request_route,
    input plen_t [NPORT-1:0] request_len,
    output logic [NPORT-1:0] no_room,

    // OUTPUT STATE
    input logic blocked,  // fenced, in reset or not ready
    input logic [NPORT-1:0] port_blocked_last,  // fenced or in reset last cycle, every port
    input logic [NSAQ-1:0] cam_valid,
    input prefix_t [NSAQ-1:0] cam_entry,
    input logic [NSAQ-1:0][NSAQ-1:0] cam_order,  // [k][j]: entry k wins over j
    input logic cam_change,
    input logic free_valid,
    input oq_t free_q,
    input pkt_cells_t free_cells,
    input logic done,  // a granted packet left the crossbar
    output logic full,
    output logic stale,  // blocked or a CAM change last cycle
    output logic giveback,  // cells of last cycle's withdrawn grant return now

    // HELD GRANT
    output logic [NPORT-1:0] pick_onehot,  // winner of this cycle, held from the next
    output logic grant_held,
    output logic grant_valid,
    output logic [NPORT-1:0] grant_src_onehot,
    output port_t grant_src,
    output oq_t grant_oq,
    output pkt_cells_t grant_cells
);

  localparam int ALLOW_W = $clog2(OUT_NQ_ALLOW_CELLS + 1);
  localparam int ROOM_W = ALLOW_W + 2;  // room in payload words
  localparam int PEND_W = $clog2(XBAR_PEND + 1);

  logic [PEND_W-1:0] pending;  // granted, eop not yet through the crossbar

  // HEADROOM PER QUEUE
  // The headroom register holds the grants shown so far but not the held grant, whose cells
  // are taken off here from flops. The room is compared in payload words (four to a cell).
  // The arbiter's winner then only loads registers, so a queue head reaches no adder.
  logic [NOQ-1:0] grant_queue;  // one-hot, of the held grant
  logic [NOQ-1:0][ALLOW_W-1:0] headroom;
  logic [NOQ-1:0][ALLOW_W-1:0] held_charge;
  logic [NOQ-1:0][ALLOW_W-1:0] room_now;
  logic [NOQ-1:0][ROOM_W-1:0] word_room;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      held_charge[q] = (grant_held && grant_queue[q]) ? ALLOW_W'(grant_cells) : '0;
      room_now[q] = headroom[q] - held_charge[q];
      word_room[q] = {room_now[q], 2'b00};
    end
  end

  assign full = {1'b0, pending} + (PEND_W + 1)'(grant_held) == (PEND_W + 1)'(XBAR_PEND);

  // CAM COPY
  // Entries, masks and the match order are copied into flops, so the lookup starts from
  // registers. The copy is a cycle late, so a lookup is cancelled by a change pulse or a
  // blocked cycle in the cycle before it or in its own cycle, both read from the registered
  // flag. A reset may clear the CAM without a pulse, but the output is not ready meanwhile.
  logic [NSAQ-1:0] copy_valid;
  route_t [NSAQ-1:0] copy_prefix;
  route_t [NSAQ-1:0] copy_mask;
  logic [NSAQ-1:0][NSAQ-1:0] copy_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid <= '0;
      stale <= 1'b1;
    end else begin
      for (int k = 0; k < NSAQ; k++) copy_valid[k] <= cam_valid[k] && cam_entry[k].len != '0;
      stale <= cam_change || blocked;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      copy_prefix[k] <= cam_entry[k].prefix;
      copy_mask[k]   <= prefix_mask(cam_entry[k].len);
    end
    copy_order <= cam_order;
  end

  // CAM LOOKUP PER INPUT
  // Every input's route is matched against this output's own CAM, which keeps the CAM select
  // off the request path.
  logic [NPORT-1:0][NOQ-1:0] lookup_queue;  // one-hot output queue

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      logic [NSAQ-1:0] match;
      for (int k = 0; k < NSAQ; k++) begin
        match[k] = copy_valid[k] && (request_route[i] & copy_mask[k]) == copy_prefix[k];
      end
      lookup_queue[i][0] = match == '0;
      for (int k = 0; k < NSAQ; k++) begin
        lookup_queue[i][k+1] = match[k];
        for (int j = 0; j < NSAQ; j++) begin
          if (j != k) lookup_queue[i][k+1] &= !match[j] || copy_order[k][j];
        end
      end
    end
  end

  // CANDIDATES
  // The count seen here already holds every earlier decision, and one admission per cycle keeps
  // it exact. A free in this cycle is only taken into account from the next one. A request
  // into an output that was blocked last cycle is refused here, and one blocked now is
  // withdrawn at the grant in the next cycle.
  logic [NPORT-1:0] aimed;
  logic [NPORT-1:0] fits;
  logic [NPORT-1:0] candidate;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      aimed[i] = request_valid[i] && request_out[i][PORT] && !stale;
      fits[i]  = 1'b0;
      for (int q = 0; q < NOQ; q++) begin
        fits[i] |= lookup_queue[i][q] && ROOM_W'(request_len[i]) <= word_room[q];
      end
      candidate[i] = aimed[i] && fits[i] && !full;
      no_room[i]   = aimed[i] && !fits[i];
    end
  end

  // INPUT ARBITER
  // Round robin with the priority kept as the last winner, from which the mask of the inputs
  // after it is formed in the next cycle. The winner then goes to registers with no logic
  // behind it.
  logic [NPORT-1:0] winner_onehot;
  logic [NPORT-1:0] last_winner;
  logic [NPORT-1:0] first;  // inputs after the last winner, served before the others
  logic [NPORT-1:0] first_candidate;
  logic [NPORT-1:0] first_lowest;
  logic [NPORT-1:0] any_lowest;
  logic winner_valid;

  function automatic logic [NPORT-1:0] ones_below(input logic [NPORT-1:0] bits);
    logic [NPORT-1:0] span;
    span = bits << 1;
    for (int shift = 1; shift < NPORT; shift = shift * 2) span = span | (span << shift);
    return span;
  endfunction

  assign first = ones_below(last_winner);
  assign first_candidate = candidate & first;
  assign first_lowest = first_candidate & ~ones_below(first_candidate);
  assign any_lowest = candidate & ~ones_below(candidate);
  assign winner_onehot = (first_candidate != '0) ? first_lowest : any_lowest;
  assign winner_valid = candidate != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_winner <= '0;
    end else if (winner_valid) begin
      last_winner <= winner_onehot;
    end
  end

  assign pick_onehot = winner_onehot;

  // GRANT REGISTER
  // The lookup, output queue number and cells of every input are held, and the winner selects
  // them after the register, so each grant field is one select behind the flops.
  logic [NPORT-1:0][NOQ-1:0] held_queue;
  oq_t [NPORT-1:0] held_oq;
  pkt_cells_t [NPORT-1:0] held_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_held <= 1'b0;
    end else begin
      grant_held <= winner_valid;
    end
  end

  oq_t [NPORT-1:0] lookup_oq;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      lookup_oq[i] = '0;
      for (int q = 0; q < NOQ; q++) lookup_oq[i] |= lookup_queue[i][q] ? oq_t'(q) : '0;
    end
  end

  always_ff @(posedge clk) begin
    grant_src_onehot <= winner_onehot;
    held_queue <= lookup_queue;
    held_oq <= lookup_oq;
    for (int i = 0; i < NPORT; i++) held_cells[i] <= cells_of(request_len[i]);
  end

  always_comb begin
    grant_src   = '0;
    grant_queue = '0;
    grant_oq    = '0;
    grant_cells = '0;
    for (int i = 0; i < NPORT; i++) begin
      grant_src |= grant_src_onehot[i] ? port_t'(i) : '0;
      grant_queue |= grant_src_onehot[i] ? held_queue[i] : '0;
      grant_oq |= grant_src_onehot[i] ? held_oq[i] : '0;
      grant_cells |= grant_src_onehot[i] ? held_cells[i] : '0;
    end
  end

  // GRANT
  // The held grant goes out unless either port was blocked or the CAM changed in the last
  // cycle, which the output and the register block show a cycle ahead of the change. The input
  // shows a grant into a fenced output as a discard, and nothing is counted for it here.
  assign grant_valid = grant_held && !stale && (grant_src_onehot & port_blocked_last) == '0;

  // COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= pending + PEND_W'(grant_valid) - PEND_W'(done);
    end
  end

  // NEXT HEADROOM
  // A held grant that is not made gives its cells back a cycle later, from a register, so
  // the late grant decision reaches no adder. The return may lag, the charge never does.
  logic [NOQ-1:0] giveback_queue;
  pkt_cells_t giveback_cells;
  logic [NOQ-1:0][ALLOW_W-1:0] headroom_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      giveback <= 1'b0;
    end else begin
      giveback <= grant_held && !grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    giveback_queue <= grant_queue;
    giveback_cells <= grant_cells;
  end

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      headroom_next[q] = room_now[q]
          + ((giveback && giveback_queue[q]) ? ALLOW_W'(giveback_cells) : '0)
          + ((free_valid && free_q == oq_t'(q)) ? ALLOW_W'(free_cells) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NOQ; q++) begin
        headroom[q] <= (q == 0) ? ALLOW_W'(OUT_NQ_ALLOW_CELLS) : ALLOW_W'(OUT_SAQ_ALLOW_CELLS);
      end
    end else begin
      headroom <= headroom_next;
    end
  end

endmodule
