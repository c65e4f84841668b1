// Queue heads of one input, their grants and discards, and the flush after a buffer fault.
module pc_inq_dequeue
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic flush_before,
    input logic soft_rst,
    input logic soft_rst_before,
    input logic [NPORT-1:0] port_fence,
    input logic [15:0] hol_timeout,

    // BUFFER
    input logic buf_fault,
    input logic buf_ready,
    input logic [NIQ-1:0] buf_head_valid,
    input header_t [NIQ-1:0] buf_head_hdr,
    input cell_cnt_t [NIQ-1:0] q_pkts,
    input logic enq_valid,
    input iq_t enq_q,
    input logic writing,
    input iq_t writing_q,
    input logic wr_end,
    input logic wr_bad,
    input logic discard_busy,

    // ISOLATION SLOTS
    input port_t [NSAQ-1:0] saq_out,
    input logic [NSAQ-1:0] saq_blocked,
    input logic [NSAQ-1:0] saq_xoff,
    input logic saq_set_valid,
    input logic [SAQ_W-1:0] saq_set_index,
    input port_t saq_set_out,  // first turn of the prefix being set

    // ALLOCATOR
    output logic [NIQ-1:0] head_valid,
    output logic [NIQ-1:0] head_eligible,
    output port_t [NIQ-1:0] head_out,
    output route_t [NIQ-1:0] head_route,
    output plen_t [NIQ-1:0] head_len,
    input logic [NIQ-1:0] head_busy,
    input logic grant_valid,
    input iq_t grant_q,
    input logic grant_discard,

    // FLUSH
    output logic buf_flush,
    output logic side_busy,   // headers refused with the busy bit, no head offered
    output logic walk_valid,
    output iq_t  walk_q,

    // DEQUEUE
    output logic deq_valid,
    output iq_t deq_q,
    output logic grant_take,
    output logic grant_drop,
    output logic discard_deq,
    output logic discard_timeout,
    output logic discard_fenced,
    output header_t grant_hdr,
    output port_t grant_dest,
    output logic [ROUTE_W-TURN_W-1:0] deq_route,  // turn 9 of a stored route is always zero
    output plen_t deq_len,
    output logic [FSEQ_W-1:0] deq_fseq,
    output port_t deq_out,
    output logic in_drop
);

  logic fault_wait;  // fault seen, waiting for the allocator to let go of every head
  logic quiet_before;
  logic rebuilding;
  cell_cnt_t [NIQ-1:0] drop_left;  // flushed packets still to be reported
  cell_cnt_t [NIQ-1:0] drop_left_next;
  logic [NIQ-1:0] drop_pending;  // drop_left is not zero
  logic drop_counted;
  logic walk_found;

  port_t [NIQ-1:0] queue_out;
  logic [NIQ-1:0] head_present;
  logic [NIQ-1:0] head_ready;
  logic [NIQ-1:0] head_fenced;
  logic [NIQ-1:0] head_held;
  logic [NIQ-1:0] head_bad;
  logic discard_free;
  logic discard_valid;
  iq_t discard_q;
  logic quiet;

  // BUFFER FLUSH
  // A buffer fault fences this side. Heads are withdrawn first, and the flush starts in the
  // cycle after the allocator held no request, so no grant can arrive for a packet that is
  // gone. A head not eligible in the two cycles before cannot be picked or granted in it.
  assign buf_flush = fault_wait && quiet_before;
  assign side_busy = fault_wait || rebuilding;

  always_ff @(posedge clk) begin
    if (flush) begin
      fault_wait   <= 1'b0;
      rebuilding   <= 1'b0;
      quiet_before <= 1'b0;
    end else begin
      quiet_before <= quiet;
      if (buf_fault) fault_wait <= 1'b1;
      else if (buf_flush) fault_wait <= 1'b0;
      rebuilding <= buf_flush || (rebuilding && !buf_ready);
    end
  end

  // Flushed packets are reported one per cycle, lowest queue first. Only rst_n clears the
  // walk, so a port reset reports the packets it drops too. Whether a queue has packets left
  // is registered with its count, so the walk starts from flops and stays short on the
  // discard path.
  always_comb begin
    walk_found = 1'b0;
    walk_q = '0;
    for (int q = NIQ - 1; q >= 0; q--) begin
      if (drop_pending[q]) begin
        walk_found = 1'b1;
        walk_q = iq_t'(q);
      end
    end
  end

  assign walk_valid = walk_found && !grant_drop;

  always_comb begin
    drop_left_next = drop_left;
    if (!rst_n) begin
      drop_left_next = '0;
    end else if (buf_flush || (soft_rst && !soft_rst_before)) begin
      drop_left_next = q_pkts;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        if (walk_valid && walk_q == iq_t'(q)) drop_left_next[q] = drop_left[q] - cell_cnt_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    drop_left <= drop_left_next;
    for (int q = 0; q < NIQ; q++) drop_pending[q] <= drop_left_next[q] != '0;
    if (!rst_n) drop_counted <= 1'b0;
    else if (buf_flush || (soft_rst && !soft_rst_before)) drop_counted <= buf_flush;
  end

  // HEADS
  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      if (q < NDQ) begin
        queue_out[q]  = port_t'(q);
        head_ready[q] = 1'b1;
      end else begin
        queue_out[q]  = saq_out[q-NDQ];
        head_ready[q] = !(saq_blocked[q-NDQ] || saq_xoff[q-NDQ]);
      end
      head_present[q] = !flush && !buf_flush && !rebuilding && buf_head_valid[q];
      head_held[q] = writing && writing_q == iq_t'(q) && q_pkts[q] == cell_cnt_t'(1);
      head_valid[q] = !flush_before && !buf_flush && !rebuilding && buf_head_valid[q];
      head_out[q] = queue_out[q];
      head_route[q] = buf_head_hdr[q].route;
      head_len[q] = buf_head_hdr[q].len;
    end
  end

  // The fence of a head is registered with the output that its queue has in the next cycle,
  // to keep the output select off the eligibility path. A SAQ's output changes only when its
  // entry is set.
  port_t [NIQ-1:0] queue_out_next;

  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      queue_out_next[q] = queue_out[q];
      if (q >= NDQ && saq_set_valid && saq_set_index == SAQ_W'(q - NDQ)) begin
        queue_out_next[q] = saq_set_out;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_fenced <= '0;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        head_fenced[q] <= port_fence[queue_out_next[q]] || port_fence[PORT];
      end
    end
  end

  assign discard_free = !grant_take && !discard_busy && !fault_wait && !walk_found;

  pc_inq_bad u_bad (
      .clk      (clk),
      .flush    (flush || buf_flush),
      .enq_valid(enq_valid),
      .enq_q    (enq_q),
      .deq_valid(deq_valid),
      .deq_q    (deq_q),
      .end_valid(wr_end),
      .end_bad  (wr_bad),
      .end_q    (writing_q),
      .head_bad (head_bad)
  );

  pc_inq_head u_head (
      .clk            (clk),
      .flush          (flush || buf_flush),
      .hol_timeout    (hol_timeout),
      .head_present   (head_present),
      .head_ready     (head_ready),
      .head_fenced    (head_fenced),
      .head_held      (head_held),
      .head_bad       (head_bad),
      .withdraw_all   (fault_wait),
      .head_busy      (head_busy),
      .deq_valid      (deq_valid),
      .deq_q          (deq_q),
      .discard_free   (discard_free),
      .head_eligible  (head_eligible),
      .discard_valid  (discard_valid),
      .discard_q      (discard_q),
      .discard_timeout(discard_timeout),
      .discard_fenced (discard_fenced),
      .quiet          (quiet)
  );

  // SELECTED QUEUES
  // Each queue is picked by comparison, so a number past the last queue reads nothing.
  always_comb begin
    grant_hdr = '0;
    grant_dest = '0;
    deq_route = '0;
    deq_len = '0;
    deq_fseq = '0;
    deq_out = '0;
    for (int q = 0; q < NIQ; q++) begin
      if (grant_q == iq_t'(q)) begin
        grant_hdr  = buf_head_hdr[q];
        grant_dest = queue_out[q];
      end
      if (deq_q == iq_t'(q)) begin
        deq_route = buf_head_hdr[q].route[ROUTE_W-TURN_W-1:0];
        deq_len   = buf_head_hdr[q].len;
        deq_fseq  = buf_head_hdr[q].fseq;
        deq_out   = queue_out[q];
      end
    end
  end

  // DEQUEUE
  assign grant_take = grant_valid && !flush;
  assign grant_drop = grant_take && grant_discard;
  assign discard_deq = discard_valid && !flush;
  assign deq_valid = grant_take || discard_deq;
  assign deq_q = grant_valid ? grant_q : discard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_drop <= 1'b0;
    end else begin
      in_drop <= discard_deq || grant_drop || (walk_valid && drop_counted);
    end
  end

endmodule
