// Error events of the input queues, one per cycle, buffer events first.
module pc_inq_events
  import pc_pkg::*;
(
    input logic clk,
    input logic flush,

    input err_event_t             buf_err,
    input logic                   repair_valid,
    input logic       [SAQ_W-1:0] repair_index,
    input logic                   lost_valid,
    input logic       [SAQ_W-1:0] lost_index,
    input logic                   timeout_valid,
    input logic                   fence_valid,
    input iq_t                    drop_q,
    input logic                   flush_valid,
    input logic                   credit_error,
    input logic  [ERR_ADDR_W-1:0] credit_addr,
    input pkt_cells_t             credit_cells,
    input logic                   alloc_refused,
    input prefix_t                refused_prefix,

    output err_event_t ev
);

  logic [NSAQ-1:0] repair_pending;
  logic [NSAQ-1:0] lost_pending;
  logic [NIQ-1:0] timeout_pending;
  logic [NIQ-1:0] fence_pending;
  logic flush_pending;
  logic credit_pending;
  logic [ERR_ADDR_W-1:0] credit_addr_q;
  logic [ERR_SYND_W-1:0] credit_syndrome_q;
  logic refused_pending;
  prefix_t refused_prefix_q;

  logic [NSAQ-1:0] repair_now;
  logic [NSAQ-1:0] lost_now;
  logic [NIQ-1:0] timeout_now;
  logic [NIQ-1:0] fence_now;
  logic [NSAQ-1:0] repair_sent;
  logic [NSAQ-1:0] lost_sent;
  logic [NIQ-1:0] timeout_sent;
  logic [NIQ-1:0] fence_sent;
  logic flush_sent;
  logic credit_sent;
  logic refused_sent;
  err_event_t event_next;

  always_comb begin
    repair_now = repair_pending;
    lost_now = lost_pending;
    timeout_now = timeout_pending;
    fence_now = fence_pending;
    if (repair_valid) repair_now[repair_index] = 1'b1;
    if (lost_valid) lost_now[lost_index] = 1'b1;
    if (timeout_valid) timeout_now[drop_q] = 1'b1;
    if (fence_valid) fence_now[drop_q] = 1'b1;
  end

  // SELECTION
  // Pending events wait while the buffer reports. A repeat of an event that is still pending is
  // merged with it.
  always_comb begin
    event_next = '0;
    event_next.unit = UNIT_INQ;
    repair_sent = '0;
    lost_sent = '0;
    timeout_sent = '0;
    fence_sent = '0;
    flush_sent = 1'b0;
    credit_sent = 1'b0;
    refused_sent = 1'b0;
    if (buf_err.valid) begin
      event_next = buf_err;
    end else if (lost_pending != '0) begin
      for (int k = NSAQ - 1; k >= 0; k--) begin
        if (lost_pending[k]) begin
          event_next = error_event(UNIT_INQ, ERR_CAM_LOST, ERR_ADDR_W'(k));
          lost_sent = NSAQ'(1) << k;
        end
      end
    end else if (repair_pending != '0) begin
      for (int k = NSAQ - 1; k >= 0; k--) begin
        if (repair_pending[k]) begin
          event_next = error_event(UNIT_INQ, ERR_CAM_PARITY, ERR_ADDR_W'(k));
          repair_sent = NSAQ'(1) << k;
        end
      end
    end else if (timeout_pending != '0) begin
      for (int q = NIQ - 1; q >= 0; q--) begin
        if (timeout_pending[q]) begin
          event_next = error_event(UNIT_INQ, ERR_HOL_TIMEOUT, ERR_ADDR_W'(q));
          timeout_sent = NIQ'(1) << q;
        end
      end
    end else if (fence_pending != '0) begin
      for (int q = NIQ - 1; q >= 0; q--) begin
        if (fence_pending[q]) begin
          event_next = error_event(UNIT_INQ, ERR_FENCED_DROP, ERR_ADDR_W'(q));
          fence_sent = NIQ'(1) << q;
        end
      end
    end else if (flush_pending) begin
      event_next.valid = 1'b1;
      event_next.code = ERR_FLUSH_DROP;
      flush_sent = 1'b1;
    end else if (credit_pending) begin
      event_next.valid = 1'b1;
      event_next.code = ERR_CREDIT;
      event_next.addr = credit_addr_q;
      event_next.syndrome = credit_syndrome_q;
      credit_sent = 1'b1;
    end else if (refused_pending) begin
      event_next.valid = 1'b1;
      event_next.code = ERR_ALLOC_REFUSED;
      event_next.addr = ERR_ADDR_W'(refused_prefix_q.prefix);
      event_next.syndrome = ERR_SYND_W'(refused_prefix_q.len);
      refused_sent = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      repair_pending <= '0;
      lost_pending <= '0;
      timeout_pending <= '0;
      fence_pending <= '0;
      flush_pending <= 1'b0;
      credit_pending <= 1'b0;
      refused_pending <= 1'b0;
      ev <= '0;
    end else begin
      repair_pending <= repair_now & ~repair_sent;
      lost_pending <= lost_now & ~lost_sent;
      timeout_pending <= timeout_now & ~timeout_sent;
      fence_pending <= fence_now & ~fence_sent;
      flush_pending <= flush_valid || (flush_pending && !flush_sent);
      credit_pending <= credit_error || (credit_pending && !credit_sent);
      refused_pending <= alloc_refused || (refused_pending && !refused_sent);
      ev <= event_next;
    end
  end

  always_ff @(posedge clk) begin
    if (credit_error && (credit_sent || !credit_pending)) begin
      credit_addr_q <= credit_addr;
      credit_syndrome_q <= ERR_SYND_W'(credit_cells);
    end
    if (alloc_refused && (refused_sent || !refused_pending)) refused_prefix_q <= refused_prefix;
  end

endmodule
