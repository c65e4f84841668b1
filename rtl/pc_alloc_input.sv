// Input stage of the allocator: queue pick, output CAM lookup and the request it holds.
module pc_alloc_input
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // QUEUE HEADS
    input logic [NIQ-1:0] head_valid,
    input logic [NIQ-1:0] head_eligible,
    input port_t [NIQ-1:0] head_out,
    input route_t [NIQ-1:0] head_route,
    input plen_t [NIQ-1:0] head_len,
    input logic xfer_done,

    // PORT AND OUTPUT STATE
    input logic input_blocked,  // fenced or in reset
    input logic [NPORT-1:0] output_blocked,
    input logic [NPORT-1:0] output_full,  // crossbar grants pending at the limit
    input logic [NPORT-1:0] cam_change,
    input logic [NPORT-1:0] room_freed,
    input logic [NPORT-1:0][NSAQ-1:0] cam_valid,
    input prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry,
    input logic [NPORT-1:0][NSAQ-1:0][NSAQ-1:0] cam_order,  // [o][k][j]: entry k wins over j

    // REQUEST TO THE OUTPUT STAGE
    output logic request_valid,
    output port_t request_out,
    output oq_t request_oq,
    output pkt_cells_t request_cells,
    input logic granted,
    input logic refused_room,

    // GRANT TO THE INPUT QUEUES
    output logic grant_valid,
    output iq_t  grant_q
);

  localparam int PEND_W = $clog2(XFER_PEND + 1);

  // Pick register, the request that the output stage resolves this cycle
  logic pick_valid;
  logic [NIQ-1:0] pick_onehot;
  iq_t pick_q;
  port_t pick_out;
  route_t pick_route;
  plen_t pick_len;
  oq_t pick_oq;

  logic [PEND_W-1:0] outstanding;  // granted, transfer not done
  logic [NIQ-1:0] parked;
  port_t [NIQ-1:0] parked_out;

  // OUTPUT OF EACH HEAD
  logic [NIQ-1:0][NPORT-1:0] head_out_onehot;

  always_comb begin
    for (int q = 0; q < NIQ; q++) head_out_onehot[q] = NPORT'(1) << head_out[q];
  end

  // ELIGIBLE HEADS
  // Counting the request in flight here keeps the transfer limit without a check in the grant
  // cycle.
  logic [NIQ-1:0] eligible;
  logic can_pick;

  assign can_pick = !input_blocked
      && ({1'b0, outstanding} + (PEND_W + 1)'(pick_valid) < (PEND_W + 1)'(XFER_PEND));

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      eligible[q] = can_pick && head_valid[q] && head_eligible[q] && !parked[q]
          && !(pick_valid && pick_onehot[q])
          && (head_out_onehot[q] & (output_blocked | output_full)) == '0;
    end
  end

  // QUEUE ARBITER
  // The pointer moves past every pick, granted or not, so a refused head never pins it.
  logic winner_valid;
  logic [NIQ-1:0] winner_onehot;
  logic [IQ_W-1:0] winner;

  pc_rr_arb #(
      .N(NIQ)
  ) u_queue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (1'b1),
      .grant_valid(winner_valid),
      .grant      (winner_onehot),
      .grant_index(winner)
  );

  // CAM LOOKUP
  // The output and the CAM entries are selected with one-hot masks, and the longest-match order
  // of each CAM comes in precomputed, to keep the lookup short behind the queue arbiter.
  logic [NPORT-1:0] lookup_out_onehot;
  port_t lookup_out;
  route_t lookup_route;
  plen_t lookup_len;
  logic [NSAQ-1:0] lookup_valid;
  prefix_t [NSAQ-1:0] lookup_entry;
  logic [NSAQ-1:0][NSAQ-1:0] lookup_order;
  logic [NSAQ-1:0] lookup_match;
  logic [NSAQ-1:0] lookup_best;
  oq_t lookup_oq;

  always_comb begin
    lookup_out_onehot = '0;
    lookup_out = '0;
    lookup_route = '0;
    lookup_len = '0;
    for (int q = 0; q < NIQ; q++) begin
      lookup_out_onehot |= winner_onehot[q] ? head_out_onehot[q] : '0;
      lookup_out |= winner_onehot[q] ? head_out[q] : '0;
      lookup_route |= winner_onehot[q] ? head_route[q] : '0;
      lookup_len |= winner_onehot[q] ? head_len[q] : '0;
    end
  end

  always_comb begin
    lookup_valid = '0;
    lookup_entry = '0;
    lookup_order = '0;
    for (int o = 0; o < NPORT; o++) begin
      lookup_valid |= lookup_out_onehot[o] ? cam_valid[o] : '0;
      lookup_entry |= lookup_out_onehot[o] ? cam_entry[o] : '0;
      lookup_order |= lookup_out_onehot[o] ? cam_order[o] : '0;
    end
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      lookup_match[k] = lookup_valid[k] && prefix_match(lookup_route, lookup_entry[k]);
    end
    for (int k = 0; k < NSAQ; k++) begin
      lookup_best[k] = lookup_match[k];
      for (int j = 0; j < NSAQ; j++) begin
        if (j != k) lookup_best[k] &= !lookup_match[j] || lookup_order[k][j];
      end
    end
    lookup_oq = '0;
    for (int k = 0; k < NSAQ; k++) lookup_oq |= lookup_best[k] ? oq_t'(k + 1) : '0;
  end

  // PICK REGISTER
  // A pick whose CAM changes in the lookup cycle is dropped, because the entry it saw may be gone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= winner_valid && (lookup_out_onehot & cam_change) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (winner_valid) begin
      pick_onehot <= winner_onehot;
      pick_q <= winner;
      pick_out <= lookup_out;
      pick_route <= lookup_route;
      pick_len <= lookup_len;
      pick_oq <= lookup_oq;
    end
  end

  // REQUEST CHECK
  // The head is compared again because the queue unit may drop a head while it is looked up.
  logic head_same;

  always_comb begin
    head_same = 1'b0;
    for (int q = 0; q < NIQ; q++) begin
      head_same |= pick_onehot[q] && head_valid[q] && head_eligible[q] && head_out[q] == pick_out
          && head_route[q] == pick_route && head_len[q] == pick_len;
    end
  end

  assign request_valid = pick_valid && head_same && !input_blocked && !cam_change[pick_out];
  assign request_out = pick_out;
  assign request_oq = pick_oq;
  assign request_cells = cells_of(pick_len);

  assign grant_valid = granted;
  assign grant_q = pick_q;

  // OUTSTANDING TRANSFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + PEND_W'(granted) - PEND_W'(xfer_done);
    end
  end

  // PARKED HEADS
  // A head refused for room waits for a free at its output. It is not parked when that output
  // frees cells in the refusal cycle itself, because the room it lacked may already be there.
  always_ff @(posedge clk) begin
    if (!rst_n || input_blocked) begin
      parked <= '0;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        logic release_park;
        logic set_park;
        release_park = !head_valid[q] || head_out[q] != parked_out[q] || room_freed[parked_out[q]]
            || cam_change[parked_out[q]] || output_blocked[parked_out[q]];
        set_park = refused_room && pick_onehot[q] && !room_freed[pick_out] && !cam_change[pick_out];
        parked[q] <= (parked[q] && !release_park) || set_park;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NIQ; q++) begin
      if (refused_room && pick_onehot[q]) parked_out[q] <= pick_out;
    end
  end

endmodule
