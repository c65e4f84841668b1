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
    output logic [NIQ-1:0] head_busy,
    input logic xfer_done,

    // PORT AND OUTPUT STATE
    input logic input_blocked,  // fenced or in reset
    input logic input_blocked_last,
    input logic [NPORT-1:0] output_closed,  // blocked last cycle, or crossbar grants at the limit
    input logic [NPORT-1:0] output_blocked,
    input logic [NPORT-1:0] output_fenced,  // fenced last cycle
    input logic [NPORT-1:0] output_refusing,  // stale and not fenced last cycle
    input logic [NPORT-1:0] room_changed,  // a free, a CAM change or a grant not made

    // REQUEST TO THE OUTPUT STAGES
    output logic request_valid,
    output logic [NPORT-1:0] request_out,  // one-hot
    output route_t request_route,
    output plen_t request_len,
    input logic refused_room,
    input logic grant_held,  // an output picked the request last cycle

    // GRANT TO THE INPUT QUEUES
    output logic grant_valid,
    output logic grant_discard,
    output iq_t  grant_q
);

  localparam int PEND_W = $clog2(XFER_PEND + 1);

  logic pick_valid;
  logic [NIQ-1:0] pick_onehot;

  logic [NIQ-1:0] grant_onehot;
  logic [NPORT-1:0] grant_out;

  logic [PEND_W-1:0] outstanding;  // granted, transfer not done
  logic [NIQ-1:0] parked;
  port_t [NIQ-1:0] parked_out;

  // PER-QUEUE DECODE
  logic [NIQ-1:0][NPORT-1:0] head_out_onehot;

  always_comb begin
    for (int q = 0; q < NIQ; q++) head_out_onehot[q] = NPORT'(1) << head_out[q];
  end

  // ELIGIBLE HEADS
  // A queue is free again in the cycle its grant is shown. It may then be picked for the head
  // that follows, which the request stage reads a cycle later, so one queue can be granted every
  // second cycle.
  logic [NIQ-1:0] eligible;
  logic can_pick;

  assign can_pick = !input_blocked_last && ({1'b0, outstanding} + (PEND_W + 1)'(grant_held)
      + (PEND_W + 1)'(pick_valid) < (PEND_W + 1)'(XFER_PEND));

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      eligible[q] = can_pick && head_valid[q] && head_eligible[q] && !parked[q]
          && !(pick_valid && pick_onehot[q])
          && (head_out_onehot[q] & output_closed) == '0;
    end
  end

  // QUEUE ARBITER
  // The pointer moves past every pick, granted or not, so a refused head never pins it.
  logic winner_valid;
  logic [NIQ-1:0] winner_onehot;

  // The queue is kept one-hot, so the arbiter's index goes unused.
  /* verilator lint_off PINCONNECTEMPTY */
  pc_rr_arb #(
      .N(NIQ)
  ) u_queue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (1'b1),
      .grant_valid(winner_valid),
      .grant      (winner_onehot),
      .grant_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= winner_valid;
    end
  end

  always_ff @(posedge clk) pick_onehot <= winner_onehot;

  // REQUEST
  // The picked queue is read again here, so the request carries the head shown in this cycle.
  // The port state that the pick and the request stages see is a cycle old, which keeps it
  // off their paths. The grant is checked against the port state as it stands.
  logic  picked_present;
  port_t request_port;

  always_comb begin
    picked_present = 1'b0;
    request_out = '0;
    request_port = '0;
    request_route = '0;
    request_len = '0;
    for (int q = 0; q < NIQ; q++) begin
      picked_present |= pick_onehot[q] && head_valid[q] && head_eligible[q];
      request_out |= pick_onehot[q] ? head_out_onehot[q] : '0;
      request_port |= pick_onehot[q] ? head_out[q] : '0;
      request_route |= pick_onehot[q] ? head_route[q] : '0;
      request_len |= pick_onehot[q] ? head_len[q] : '0;
    end
  end

  assign request_valid = pick_valid && picked_present && !input_blocked_last;

  // GRANT REGISTER
  // The copy of the request is loaded in every cycle, because an enable from the output
  // arbiters would sit at the end of the longest path.
  always_ff @(posedge clk) begin
    grant_onehot <= pick_onehot;
    grant_out <= request_out;
  end

  always_comb begin
    grant_q = '0;
    for (int q = 0; q < NIQ; q++) grant_q |= grant_onehot[q] ? iq_t'(q) : '0;
  end

  // BUSY HEADS
  // A queue is busy while its pick is in the request stage and while its grant is held. The
  // queue unit keeps a busy head in place, so the grant needs no second look at the head.
  assign head_busy = (pick_valid ? pick_onehot : '0) | (grant_held ? grant_onehot : '0);

  // GRANT
  // The grant is decided from flops alone. A grant into an output fenced last cycle is shown
  // as a discard. A grant into an output that was in reset, not ready or changing its CAM
  // last cycle is withdrawn and the head is asked for again.
  assign grant_valid = grant_held && !input_blocked_last && (grant_out & output_refusing) == '0;
  assign grant_discard = grant_valid && (grant_out & output_fenced) != '0;

  // OUTSTANDING TRANSFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + PEND_W'(grant_valid && !grant_discard) - PEND_W'(xfer_done);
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
