// Grant order and crossbar arrivals of one output port.
module pc_outq_arrive
  import pc_pkg::*;
#(
    parameter  int ORDER_W     = 8,
    // twice the crossbar's pending grants
    localparam int GRANT_DEPTH = 8,
    localparam int GRANT_CNT_W = $clog2(GRANT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst,
    input logic stream_rst,
    input logic port_reset,
    input logic flush_now,

    // GRANTS
    input logic grant_valid,
    input oq_t grant_q,
    input port_t grant_src,
    input pkt_cells_t grant_cells,
    output logic grant_full,
    output logic grant_empty,
    output oq_t grant_head_q,
    output port_t grant_head_src,
    output pkt_cells_t grant_head_cells,
    output logic [GRANT_CNT_W-1:0] stale_count,  // oldest grants, dropped on arrival
    output logic [NOQ-1:0][GRANT_CNT_W-1:0] queue_pending,
    output logic [ORDER_W-1:0] cancel_behind,

    // BEATS
    input logic beat_valid,
    input logic beat_sop,
    input logic beat_eop,
    input oq_t beat_oq,
    output logic header_beat,
    output logic absorb,  // a granted packet dropped on arrival
    output logic absorb_counted,  // and counted in its queue, after a buffer fault
    output logic enq_valid,
    output logic cancel_valid,
    output logic wr_valid,
    output logic wr_end,
    output logic in_packet,
    output logic writing,
    output oq_t writing_q
);

  typedef struct packed {
    oq_t q;
    port_t src;
    pkt_cells_t cells;
  } grant_t;

  // GRANT ORDER
  // Grants and the crossbar framing are tracked through a port reset, so that packets
  // granted before it are recognized and dropped when they arrive after it.
  grant_t grant_in;
  grant_t grant_head;
  logic grant_push;
  logic grant_pop;
  logic [GRANT_CNT_W-1:0] grant_count;
  logic [GRANT_CNT_W-1:0] grant_count_next;
  logic [GRANT_CNT_W-1:0] reset_stale;  // stale grants made before a port reset

  assign grant_in = '{q: grant_q, src: grant_src, cells: grant_cells};
  assign grant_push = grant_valid && !grant_full;
  assign grant_pop = beat_valid && beat_sop && !grant_empty;
  assign grant_count_next = grant_count + GRANT_CNT_W'(grant_push) - GRANT_CNT_W'(grant_pop);
  assign grant_head_q = grant_head.q;
  assign grant_head_src = grant_head.src;
  assign grant_head_cells = grant_head.cells;

  pc_fifo #(
      .WIDTH($bits(grant_t)),
      .DEPTH(GRANT_DEPTH)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (grant_push),
      .push_data(grant_in),
      .full     (grant_full),
      .pop      (grant_pop),
      .pop_data (grant_head),
      .empty    (grant_empty),
      .count    (grant_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_count <= '0;
      reset_stale <= '0;
    end else begin
      if (flush_now) stale_count <= grant_count_next;
      else if (grant_pop && (stale_count != '0)) stale_count <= stale_count - GRANT_CNT_W'(1);
      if (port_reset) reset_stale <= grant_count_next;
      else if (grant_pop && (reset_stale != '0)) reset_stale <= reset_stale - GRANT_CNT_W'(1);
    end
  end

  // BEAT DECODE
  // A grant cancelled at its input arrives as one beat with sop and eop. It carries nothing and
  // leaves its queue at once.
  logic sop_beat;
  logic cancel_beat;
  logic packet_stale;
  logic accept;
  logic dropping;

  assign sop_beat = beat_valid && beat_sop;
  assign header_beat = sop_beat && !beat_eop;
  assign cancel_beat = sop_beat && beat_eop;
  assign packet_stale = (stale_count != '0);
  assign accept = !flush_now && !packet_stale;
  assign absorb = sop_beat && !accept;
  assign absorb_counted = absorb && !port_reset && (reset_stale == '0);
  assign enq_valid = header_beat && accept;
  assign cancel_valid = cancel_beat && accept;
  assign wr_valid = beat_valid && !beat_sop && in_packet && !dropping && !flush_now;
  assign wr_end = wr_valid && beat_eop;

  // GRANTS IN FLIGHT PER QUEUE
  // Grants made before a port reset are left out.
  logic [NOQ-1:0] queue_granted;
  logic [NOQ-1:0] queue_arrived;
  logic [GRANT_CNT_W-1:0] head_pending;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      queue_granted[q] = grant_push && (grant_q == oq_t'(q));
      queue_arrived[q] = sop_beat && !port_reset && (reset_stale == '0)
          && (grant_head.q == oq_t'(q));
    end
  end

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      queue_pending <= '0;
    end else begin
      for (int q = 0; q < NOQ; q++) begin
        queue_pending[q] <= queue_pending[q] + GRANT_CNT_W'(queue_granted[q])
            - GRANT_CNT_W'(queue_arrived[q]);
      end
    end
  end

  // The queue is picked by comparison, so a number past the last queue reads nothing.
  always_comb begin
    head_pending = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (grant_head.q == oq_t'(q)) head_pending = queue_pending[q];
    end
  end

  assign cancel_behind = ORDER_W'(head_pending - GRANT_CNT_W'(1));

  // PACKET FRAMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      dropping  <= 1'b0;
    end else if (header_beat) begin
      in_packet <= 1'b1;
      dropping  <= !accept;
    end else if (beat_valid && beat_eop) begin
      in_packet <= 1'b0;
      dropping  <= 1'b0;
    end else if (flush_now && in_packet) begin
      dropping <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      writing <= 1'b0;
    end else if (enq_valid) begin
      writing <= 1'b1;
    end else if (wr_end) begin
      writing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) writing_q <= beat_oq;
  end

endmodule
