// Cells of the output queues as the allocator counts them, and the frees that return them.
module pc_outq_free
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush_now, // every cell still owed moves to the flush count

    // GRANTS
    input logic grant_valid,
    input oq_t grant_q,
    input pkt_cells_t grant_cells,

    // PACKETS THAT LEAVE
    input logic stream_free,  // last word taken by the transmitter
    input oq_t stream_q,
    input pkt_cells_t stream_cells,
    input logic sink_end,  // rows of a timed-out packet thrown away
    input oq_t sink_q,
    input pkt_cells_t sink_cells,
    input logic release_valid,  // the buffer counts a cell free
    input oq_t release_q,  // queue of a discard, NOQ for a read that is sent
    input logic cancel_free,  // cancelled grant arrived
    input oq_t cancel_q,
    input pkt_cells_t cancel_cells,

    // FREES TO THE ALLOCATOR
    output logic free_valid,
    output oq_t free_q,
    output pkt_cells_t free_cells,
    output cell_cnt_t [NOQ-1:0] owed,
    output cell_cnt_t [NOQ-1:0] flush
);

  // SINK AND DISCARD RETURNS
  // The last row of a sunk packet can be thrown away two cycles after the reader issues it, and
  // the free register would then show it a cycle before the buffer counts the last cell free,
  // so the sink's free waits a cycle. A discard gives its cells back one at a time, as the
  // buffer counts each of them.
  logic sink_free;
  oq_t sink_free_q;
  pkt_cells_t sink_free_cells;
  logic discard_free;

  always_ff @(posedge clk) begin
    if (!rst_n) sink_free <= 1'b0;
    else sink_free <= sink_end;
  end

  always_ff @(posedge clk) begin
    if (sink_end) begin
      sink_free_q <= sink_q;
      sink_free_cells <= sink_cells;
    end
  end

  assign discard_free = release_valid && (release_q < oq_t'(NOQ));

  // ONE FREE PER CYCLE
  // The first packet or discarded cell that leaves is freed at once. The others of that cycle,
  // and everything owed at a flush, go to the flush count, which is returned in frees of up to
  // eight cells in cycles with nothing else to free.
  logic engine_free;
  oq_t engine_q;
  pkt_cells_t engine_cells;
  logic cancel_now;
  logic flush_found;
  oq_t flush_q;
  pkt_cells_t flush_cells;
  logic flush_take;
  cell_cnt_t [NOQ-1:0] owed_next;

  assign engine_free = stream_free || sink_free || discard_free;
  assign engine_q = stream_free ? stream_q : sink_free ? sink_free_q : release_q;
  assign engine_cells = stream_free ? stream_cells : sink_free ? sink_free_cells : pkt_cells_t'(1);
  assign cancel_now = cancel_free && !engine_free;

  always_comb begin
    flush_found = 1'b0;
    flush_q = '0;
    flush_cells = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (!flush_found && (flush[q] != '0)) begin
        flush_found = 1'b1;
        flush_q = oq_t'(q);
        flush_cells = (flush[q] > cell_cnt_t'(MAX_PKT_CELLS)) ? pkt_cells_t'(MAX_PKT_CELLS)
            : pkt_cells_t'(flush[q]);
      end
    end
  end

  assign flush_take = flush_found && !engine_free && !cancel_free;

  // COUNTS
  // The allocator makes no grant in a flush cycle, so the flush count is formed without the
  // grant and no grant reaches its subtractors.
  cell_cnt_t [NOQ-1:0] owed_kept;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      owed_kept[q] = owed[q]
          - ((free_valid && (free_q == oq_t'(q))) ? cell_cnt_t'(free_cells) : '0);
    end
  end

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      owed_next[q] = owed[q];
      if (grant_valid && (grant_q == oq_t'(q))) begin
        owed_next[q] = owed_next[q] + cell_cnt_t'(grant_cells);
      end
      if (free_valid && (free_q == oq_t'(q))) begin
        owed_next[q] = owed_next[q] - cell_cnt_t'(free_cells);
      end
    end
  end

  // NEXT FLUSH COUNTS
  // The stream's free follows the transmitter's handshake and a cancel the crossbar beat, both
  // late in the cycle, so the counts are formed for every combination of the two and they only
  // select.
  cell_cnt_t [1:0][1:0][NOQ-1:0] flush_next;  // [stream free][cancel]

  always_comb begin
    for (int with_stream = 0; with_stream < 2; with_stream++) begin
      for (int with_cancel = 0; with_cancel < 2; with_cancel++) begin
        logic stream;
        logic cancel;
        logic engine;
        oq_t out_q;
        pkt_cells_t out_cells;
        logic take;
        stream = with_stream == 1;
        cancel = with_cancel == 1;
        engine = stream || sink_free || discard_free;
        out_q = stream ? stream_q : sink_free ? sink_free_q : release_q;
        out_cells = stream ? stream_cells : sink_free ? sink_free_cells : pkt_cells_t'(1);
        take = flush_found && !engine && !cancel;
        for (int q = 0; q < NOQ; q++) begin
          cell_cnt_t taken;
          cell_cnt_t deferred;
          taken = (take && (flush_q == oq_t'(q))) ? cell_cnt_t'(flush_cells) : '0;
          deferred = '0;
          if (sink_free && stream && (sink_free_q == oq_t'(q))) begin
            deferred = deferred + cell_cnt_t'(sink_free_cells);
          end
          if (discard_free && (stream || sink_free) && (release_q == oq_t'(q))) begin
            deferred = deferred + cell_cnt_t'(1);
          end
          if (cancel && engine && (cancel_q == oq_t'(q))) begin
            deferred = deferred + cell_cnt_t'(cancel_cells);
          end
          if (flush_now) begin
            flush_next[with_stream][with_cancel][q] = owed_kept[q] - taken
                - ((engine && (out_q == oq_t'(q))) ? cell_cnt_t'(out_cells) : '0);
          end else begin
            flush_next[with_stream][with_cancel][q] = flush[q] + deferred - taken;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed  <= '0;
      flush <= '0;
    end else begin
      owed  <= owed_next;
      flush <= flush_next[stream_free][cancel_free];
    end
  end

  // FREE REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) free_valid <= 1'b0;
    else free_valid <= engine_free || cancel_free || flush_take;
  end

  always_ff @(posedge clk) begin
    if (engine_free) begin
      free_q <= engine_q;
      free_cells <= engine_cells;
    end else if (cancel_now) begin
      free_q <= cancel_q;
      free_cells <= cancel_cells;
    end else if (flush_take) begin
      free_q <= flush_q;
      free_cells <= flush_cells;
    end
  end

endmodule
