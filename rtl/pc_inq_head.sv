// Head eligibility, head-of-queue timers and discard selection of the input queues.
module pc_inq_head
  import pc_pkg::*;
(
    input logic clk,
    input logic flush,

    input logic [    15:0] hol_timeout,   // 0 disables
    input logic [ NIQ-1:0] head_present,
    input logic [ NIQ-1:0] head_ready,    // not blocked and not in Xoff
    input logic [ NIQ-1:0] head_fenced,   // output or own port fenced, registered
    input logic [ NIQ-1:0] head_held,     // head packet still being written
    input logic [ NIQ-1:0] head_bad,      // head trailer arrived bad
    input logic            withdraw_all,  // buffer flush waiting to start
    input logic [ NIQ-1:0] head_busy,
    input logic            deq_valid,
    input iq_t             deq_q,
    input logic            discard_free,  // discard path idle and no grant in this cycle

    output logic [NIQ-1:0] head_eligible,
    output logic           discard_valid,
    output iq_t            discard_q,
    output logic           discard_timeout,  // timed out and not fenced, in the candidate cycle
    output logic           discard_fenced,   // output or own port fenced, in the candidate cycle
    output logic           quiet             // no head eligible now or last cycle, none busy
);

  logic [NIQ-1:0][15:0] timer;
  logic [NIQ-1:0] expired;
  logic [NIQ-1:0] doomed;
  logic [NIQ-1:0] eligible_before;
  logic [NIQ-1:0] dequeued;
  logic [NIQ-1:0] candidate;
  logic [NIQ-1:0] candidate_before;
  logic [NIQ-1:0] droppable;
  logic [NIQ-1:0] fenced_before;  // drop reasons of the candidate cycle
  logic [NIQ-1:0] timeout_before;

  // TIMERS
  // A head is timed from its first cycle in the queue, whatever its state, and the timer
  // restarts with every dequeue of the queue. The expiry is registered with the count, so the
  // compare stays out of the discard path.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NIQ; q++) begin
      if (flush || !head_present[q] || (deq_valid && deq_q == iq_t'(q))) begin
        timer[q]   <= '0;
        expired[q] <= 1'b0;
      end else if (timer[q] != '1) begin
        timer[q]   <= timer[q] + 16'd1;
        expired[q] <= hol_timeout != '0 && timer[q] + 16'd1 >= hol_timeout;
      end
    end
  end

  // WITHDRAWAL
  // A head to be dropped is first made ineligible. It becomes a candidate when it has been
  // ineligible for two cycles and has no request in the allocator, so no grant can still name
  // it, and it is dropped from the next cycle on. The allocator cannot pick it in between, so
  // the grant and the busy heads of that cycle stay off the discard select. A grant in the
  // meantime wins and the head leaves normally. A candidate stays ineligible in that cycle
  // even if its fence is cleared, so the eligible heads stay off the discard select.
  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      doomed[q] = expired[q] || head_fenced[q] || head_bad[q];
      head_eligible[q] = head_ready[q] && !doomed[q] && !withdraw_all && !candidate_before[q];
      dequeued[q] = deq_valid && deq_q == iq_t'(q);
      candidate[q] = head_present[q] && doomed[q] && !head_held[q] && !head_eligible[q]
          && !eligible_before[q] && !head_busy[q] && !dequeued[q];
      droppable[q] = candidate_before[q];
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      eligible_before  <= '0;
      candidate_before <= '0;
    end else begin
      eligible_before  <= head_eligible;
      candidate_before <= candidate;
    end
  end

  // The reasons are registered with the candidate, so a drop reports the reason that decided
  // it even if the fence is cleared or the timeout turned off in the drop cycle.
  always_ff @(posedge clk) begin
    if (flush) begin
      fenced_before  <= '0;
      timeout_before <= '0;
    end else begin
      fenced_before  <= head_fenced;
      timeout_before <= expired & ~head_fenced;
    end
  end

  assign quiet = head_eligible == '0 && eligible_before == '0 && head_busy == '0;

  // DISCARD SELECTION
  always_comb begin
    discard_valid = 1'b0;
    discard_q = '0;
    discard_timeout = 1'b0;
    discard_fenced = 1'b0;
    for (int q = NIQ - 1; q >= 0; q--) begin
      if (droppable[q]) begin
        discard_valid = discard_free;
        discard_q = iq_t'(q);
        discard_timeout = timeout_before[q];
        discard_fenced = fenced_before[q];
      end
    end
  end

endmodule
