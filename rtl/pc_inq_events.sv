// Error events of the input queues, buffer events first, and discard events beside them.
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

    output err_event_t ev,
    output err_event_t drop_ev  // timeout and fence discards
);

  localparam int LOST_BASE = 0;
  localparam int REPAIR_BASE = LOST_BASE + NSAQ;
  localparam int FLUSH_BIT = REPAIR_BASE + NSAQ;
  localparam int CREDIT_BIT = FLUSH_BIT + 1;
  localparam int REFUSED_BIT = CREDIT_BIT + 1;
  localparam int SOURCES = REFUSED_BIT + 1;

  logic [SOURCES-1:0] raise;
  logic [SOURCES-1:0] pending;
  logic [SOURCES-1:0] sent;
  err_event_t [SOURCES-1:0] entry;
  logic [ERR_ADDR_W-1:0] credit_addr_q;
  logic [ERR_SYND_W-1:0] credit_syndrome_q;
  prefix_t refused_prefix_q;

  // SOURCES IN PRIORITY ORDER
  always_comb begin
    raise = '0;
    if (lost_valid) raise[LOST_BASE+int'(lost_index)] = 1'b1;
    if (repair_valid) raise[REPAIR_BASE+int'(repair_index)] = 1'b1;
    raise[FLUSH_BIT]   = flush_valid;
    raise[CREDIT_BIT]  = credit_error;
    raise[REFUSED_BIT] = alloc_refused;
  end

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      entry[LOST_BASE+k]   = error_event(UNIT_INQ, ERR_CAM_LOST, ERR_ADDR_W'(k));
      entry[REPAIR_BASE+k] = error_event(UNIT_INQ, ERR_CAM_PARITY, ERR_ADDR_W'(k));
    end
    entry[FLUSH_BIT] = error_event(UNIT_INQ, ERR_FLUSH_DROP, '0);
    entry[CREDIT_BIT] = error_event(UNIT_INQ, ERR_CREDIT, credit_addr_q);
    entry[CREDIT_BIT].syndrome = credit_syndrome_q;
    entry[REFUSED_BIT] = error_event(UNIT_INQ, ERR_ALLOC_REFUSED,
                                     ERR_ADDR_W'(refused_prefix_q.prefix));
    entry[REFUSED_BIT].syndrome = ERR_SYND_W'(refused_prefix_q.len);
  end

  // Buffer events go first, and the others wait while it reports.
  pc_event_pick #(
      .N(SOURCES)
  ) u_pick (
      .clk    (clk),
      .clear  (flush),
      .first  (buf_err),
      .raise  (raise),
      .entry  (entry),
      .pending(pending),
      .sent   (sent),
      .ev     (ev)
  );

  // DISCARD EVENTS
  // The reader takes one discard at a time and holds it for a cycle or more, so each discard
  // goes out from this flop in the next cycle, whatever the buffer reports.
  always_ff @(posedge clk) begin
    if (flush) begin
      drop_ev <= '0;
    end else if (timeout_valid) begin
      drop_ev <= error_event(UNIT_INQ, ERR_HOL_TIMEOUT, ERR_ADDR_W'(drop_q));
    end else if (fence_valid) begin
      drop_ev <= error_event(UNIT_INQ, ERR_FENCED_DROP, ERR_ADDR_W'(drop_q));
    end else begin
      drop_ev <= '0;
    end
  end

  // The first credit error and refused prefix of a run are the ones reported.
  always_ff @(posedge clk) begin
    if (credit_error && (sent[CREDIT_BIT] || !pending[CREDIT_BIT])) begin
      credit_addr_q <= credit_addr;
      credit_syndrome_q <= ERR_SYND_W'(credit_cells);
    end
    if (alloc_refused && (sent[REFUSED_BIT] || !pending[REFUSED_BIT])) begin
      refused_prefix_q <= refused_prefix;
    end
  end

endmodule
