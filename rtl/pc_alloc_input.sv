// Input side of the allocator: queue pick, the request it makes and the grant it holds.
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
    input logic [NPORT-1:0] room_changed,  // a free, a CAM change or a withdrawn grant

    // REQUEST TO THE OUTPUT STAGES
    output logic request_valid,
    output logic [NPORT-1:0] request_out,  // one-hot
    output route_t request_route,
    output pkt_cells_t request_cells,
    input logic granted,
    input logic refused_room,

    // GRANT TO THE INPUT QUEUES
    output logic grant_valid,
    output iq_t  grant_q
);

  localparam int PEND_W = $clog2(XFER_PEND + 1);

  logic pick_valid;
  logic [NIQ-1:0] pick_onehot;
  iq_t pick_q;

  logic grant_held;  // decided last cycle, shown now unless withdrawn
  logic [NIQ-1:0] grant_onehot;
  logic [NPORT-1:0] grant_out;
  port_t grant_port;
  route_t grant_route;
  plen_t grant_len;

  logic [PEND_W-1:0] outstanding;  // granted, transfer not done
  logic [NIQ-1:0] parked;
  port_t [NIQ-1:0] parked_out;

  // PER-QUEUE DECODE
  logic [NIQ-1:0][NPORT-1:0] head_out_onehot;
  pkt_cells_t [NIQ-1:0] head_cells;

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      head_out_onehot[q] = NPORT'(1) << head_out[q];
      head_cells[q] = cells_of(head_len[q]);
    end
  end

  // ELIGIBLE HEADS
  // A queue is free again in the cycle its grant is shown. It may then be picked for the head
  // that follows, which the request stage reads a cycle later, so one queue can be granted every
  // second cycle.
  logic [NIQ-1:0] eligible;
  logic can_pick;

  assign can_pick = !input_blocked && ({1'b0, outstanding} + (PEND_W + 1)'(grant_held)
      + (PEND_W + 1)'(pick_valid) < (PEND_W + 1)'(XFER_PEND));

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= winner_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_onehot <= winner_onehot;
    pick_q <= winner;
  end

  // REQUEST
  // The picked queue is read again here, so the request carries the head shown in this cycle.
  logic  picked_present;
  port_t request_port;
  plen_t request_len;

  always_comb begin
    picked_present = 1'b0;
    request_out = '0;
    request_port = '0;
    request_route = '0;
    request_len = '0;
    request_cells = '0;
    for (int q = 0; q < NIQ; q++) begin
      picked_present |= pick_onehot[q] && head_valid[q] && head_eligible[q];
      request_out |= pick_onehot[q] ? head_out_onehot[q] : '0;
      request_port |= pick_onehot[q] ? head_out[q] : '0;
      request_route |= pick_onehot[q] ? head_route[q] : '0;
      request_len |= pick_onehot[q] ? head_len[q] : '0;
      request_cells |= pick_onehot[q] ? head_cells[q] : '0;
    end
  end

  assign request_valid = pick_valid && picked_present && !input_blocked;

  // GRANT REGISTER
  // The copy of the request is loaded in every cycle, because an enable from the output
  // arbiters would sit at the end of the longest path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_held <= 1'b0;
    end else begin
      grant_held <= granted;
    end
  end

  always_ff @(posedge clk) begin
    grant_onehot <= pick_onehot;
    grant_q <= pick_q;
    grant_out <= request_out;
    grant_port <= request_port;
    grant_route <= request_route;
    grant_len <= request_len;
  end

  // GRANT CHECK
  // The queue unit may drop or hold back a head between the decision and the grant, and the
  // port or the CAM may change, so the held grant is withdrawn when its head is no longer the
  // same or its ports are blocked. Every head is compared in parallel, so that only a one-bit
  // select follows the compare on this path to the grant outputs.
  logic [NIQ-1:0] head_same;

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      head_same[q] = head_valid[q] && head_eligible[q] && head_out[q] == grant_port
          && head_route[q] == grant_route && head_len[q] == grant_len;
    end
  end

  assign grant_valid = grant_held && (grant_onehot & head_same) != '0 && !input_blocked
      && (grant_out & (cam_change | output_blocked)) == '0;

  // OUTSTANDING TRANSFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + PEND_W'(grant_valid) - PEND_W'(xfer_done);
    end
  end

  // PARKED HEADS
  // A head refused for room waits for a room change at its output. It is not parked when that
  // output's room changes in the refusal cycle itself, because the room it lacked may be there.
  always_ff @(posedge clk) begin
    if (!rst_n || input_blocked) begin
      parked <= '0;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        logic release_park;
        logic set_park;
        release_park = !head_valid[q] || head_out[q] != parked_out[q]
            || room_changed[parked_out[q]] || output_blocked[parked_out[q]];
        set_park = refused_room && pick_onehot[q] && (request_out & room_changed) == '0;
        parked[q] <= (parked[q] && !release_park) || set_park;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NIQ; q++) begin
      if (refused_room && pick_onehot[q]) parked_out[q] <= request_port;
    end
  end

endmodule
