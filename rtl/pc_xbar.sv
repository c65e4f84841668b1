// Registered 128-bit crossbar that connects each output to its granted inputs in grant order.
module pc_xbar
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_conn_if.xbar conn,
    pc_beat_if.dst beat_in[NPORT],
    pc_beat_if.src beat_out[NPORT],
    pc_err_if.src err
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int SLOT_W = $clog2(XBAR_PEND);
  localparam int COUNT_W = $clog2(XBAR_PEND + 1);

  // FLAT VIEW OF THE INPUT BEATS
  logic [NPORT-1:0] in_valid;
  logic [NPORT-1:0] in_ready;
  logic [NPORT-1:0][ROW_W-1:0] in_data;
  logic [NPORT-1:0][ROW_WORDS-1:0] in_wmask;
  logic [NPORT-1:0] in_sop;
  logic [NPORT-1:0] in_eop;
  logic [NPORT-1:0] in_bad;
  logic [NPORT-1:0][CRC32_W-1:0] in_crc;
  port_t [NPORT-1:0] in_port;

  for (genvar i = 0; i < NPORT; i++) begin : g_in
    assign in_valid[i] = beat_in[i].valid;
    assign in_data[i] = beat_in[i].data;
    assign in_wmask[i] = beat_in[i].wmask;
    assign in_sop[i] = beat_in[i].sop;
    assign in_eop[i] = beat_in[i].eop;
    assign in_bad[i] = beat_in[i].bad;
    assign in_crc[i] = beat_in[i].crc;
    assign in_port[i] = beat_in[i].port;
    assign beat_in[i].ready = in_ready[i];
  end

  // The crossbar raises no error events of its own.
  assign err.ev = '0;

  // GRANT FIFOS
  // Each output keeps its granted sources in slots rather than in a plain FIFO, because a port
  // reset must mark every grant of that input that has not started. The input drops those
  // without a beat, and they may still sit behind other inputs' transfers when the reset ends.
  port_t [NPORT-1:0][XBAR_PEND-1:0] slot_src;
  oq_t [NPORT-1:0][XBAR_PEND-1:0] slot_oq;
  logic [NPORT-1:0][XBAR_PEND-1:0] slot_doomed;  // source input was reset after the grant
  logic [NPORT-1:0][SLOT_W-1:0] read_slot;
  logic [NPORT-1:0][SLOT_W-1:0] write_slot;
  logic [NPORT-1:0][COUNT_W-1:0] slot_count;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(XBAR_PEND - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  logic  [NPORT-1:0] connected;
  port_t [NPORT-1:0] head_src;
  oq_t   [NPORT-1:0] head_oq;
  logic  [NPORT-1:0] head_abort;
  logic  [NPORT-1:0] started;  // a beat of the head packet has passed

  for (genvar o = 0; o < NPORT; o++) begin : g_fifo
    assign connected[o] = slot_count[o] != '0;
    assign head_src[o] = slot_src[o][read_slot[o]];
    assign head_oq[o] = slot_oq[o][read_slot[o]];
    assign head_abort[o] = connected[o] && slot_doomed[o][read_slot[o]];
  end

  // INPUT ORDER
  // An input sends its packets in the order of its grants, one grant per cycle at most. That
  // order is kept here per input, so the input's ready is a flop selected by a flop and never
  // depends on the port that the input presents. A port reset of the input keeps only a
  // transfer that has started, which the input closes with its own eop beat.
  localparam int ORDER_W = $clog2(XFER_PEND);
  localparam int ORDER_CNT_W = $clog2(XFER_PEND + 1);

  port_t [NPORT-1:0][XFER_PEND-1:0] order_out;
  logic [NPORT-1:0][ORDER_W-1:0] order_read;
  logic [NPORT-1:0][ORDER_W-1:0] order_write;
  logic [NPORT-1:0][ORDER_CNT_W-1:0] order_count;
  logic [NPORT-1:0] order_started;  // a beat of the input's oldest transfer has moved
  port_t [NPORT-1:0] order_head;
  logic [NPORT-1:0] order_push;
  port_t [NPORT-1:0] order_push_out;
  logic [NPORT-1:0] order_pop;

  function automatic logic [ORDER_W-1:0] next_order(input logic [ORDER_W-1:0] index);
    return (index == ORDER_W'(XFER_PEND - 1)) ? '0 : index + ORDER_W'(1);
  endfunction

  // The allocator decides its grants on the port state of the cycle before, so a grant made in
  // the first cycle of an input's reset reaches this unit a cycle later and is dropped like
  // one made before the reset. Such a grant arrives with the reset seen in either cycle.
  logic [NPORT-1:0] reset_seen;
  logic [NPORT-1:0] grant_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n_q) reset_seen <= '0;
    else reset_seen <= cfg.port_rst;
  end

  assign grant_dropped = cfg.port_rst | reset_seen;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      order_push[i] = 1'b0;
      order_push_out[i] = '0;
      for (int o = 0; o < NPORT; o++) begin
        if (conn.grant_valid[o] && conn.grant_src[o] == port_t'(i)) begin
          order_push[i] = !grant_dropped[i];
          order_push_out[i] = port_t'(o);
        end
      end
      order_head[i] = order_out[i][order_read[i]];
      order_pop[i]  = in_valid[i] && in_ready[i] && in_eop[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      order_read <= '0;
      order_write <= '0;
      order_count <= '0;
      order_started <= '0;
    end else begin
      for (int i = 0; i < NPORT; i++) begin
        if (cfg.port_rst[i]) begin
          order_read[i] <= order_pop[i] ? next_order(order_read[i]) : order_read[i];
          order_write[i] <= (order_started[i] && !order_pop[i]) ? next_order(
              order_read[i]
          ) : (order_pop[i] ? next_order(
              order_read[i]
          ) : order_read[i]);
          order_count[i] <= ORDER_CNT_W'(order_started[i] && !order_pop[i]);
        end else begin
          if (order_pop[i]) order_read[i] <= next_order(order_read[i]);
          if (order_push[i]) order_write[i] <= next_order(order_write[i]);
          order_count[i] <= order_count[i] + ORDER_CNT_W'(order_push[i])
              - ORDER_CNT_W'(order_pop[i]);
        end
        if (order_pop[i]) order_started[i] <= 1'b0;
        else if (in_valid[i] && in_ready[i]) order_started[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NPORT; i++) begin
      if (order_push[i]) order_out[i][order_write[i]] <= order_push_out[i];
    end
  end

  // INPUT HANDSHAKE
  // An input is ready only towards the output whose oldest grant it holds, and only while that
  // is also its own oldest transfer. Readiness stays on through a port reset, because the input
  // closes its running transfer with its own eop beat.
  logic [NPORT-1:0][NPORT-1:0] head_ready_q;  // [output][input]
  logic [NPORT-1:0][NPORT-1:0] ready_for;  // [input][output]
  logic [NPORT-1:0] move;  // per output, a beat moves this cycle
  logic [NPORT-1:0] pop;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      for (int o = 0; o < NPORT; o++) ready_for[i][o] = head_ready_q[o][i];
      in_ready[i] = (order_count[i] != '0) && ready_for[i][order_head[i]];
    end
    for (int o = 0; o < NPORT; o++) begin
      move[o] = 1'b0;
      for (int i = 0; i < NPORT; i++) begin
        move[o] |= head_ready_q[o][i] && in_valid[i] && in_port[i] == port_t'(o);
      end
      pop[o] = head_abort[o] || (move[o] && (head_ready_q[o] & in_eop) != '0);
    end
  end

  // BEAT SELECT
  // The ready register of an output is one-hot at its head source whenever a beat can move,
  // so it selects the beat directly and the late beat fields see no index decode.
  logic [NPORT-1:0][ROW_W-1:0] head_data;
  logic [NPORT-1:0][ROW_WORDS-1:0] head_wmask;
  logic [NPORT-1:0] head_sop;
  logic [NPORT-1:0] head_eop;
  logic [NPORT-1:0] head_bad;
  logic [NPORT-1:0][CRC32_W-1:0] head_crc;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      head_data[o]  = '0;
      head_wmask[o] = '0;
      head_sop[o]   = 1'b0;
      head_eop[o]   = 1'b0;
      head_bad[o]   = 1'b0;
      head_crc[o]   = '0;
      for (int i = 0; i < NPORT; i++) begin
        head_data[o] |= head_ready_q[o][i] ? in_data[i] : '0;
        head_wmask[o] |= head_ready_q[o][i] ? in_wmask[i] : '0;
        head_sop[o] |= head_ready_q[o][i] && in_sop[i];
        head_eop[o] |= head_ready_q[o][i] && in_eop[i];
        head_bad[o] |= head_ready_q[o][i] && in_bad[i];
        head_crc[o] |= head_ready_q[o][i] ? in_crc[i] : '0;
      end
    end
  end

  // SLOT UPDATE
  logic [NPORT-1:0][XBAR_PEND-1:0] doomed_next;
  logic [NPORT-1:0][SLOT_W-1:0] read_next;
  logic [NPORT-1:0][COUNT_W-1:0] count_next;
  port_t [NPORT-1:0] head_src_next;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      for (int s = 0; s < XBAR_PEND; s++) begin
        doomed_next[o][s] = slot_doomed[o][s]
            || (cfg.port_rst[slot_src[o][s]] && !(started[o] && SLOT_W'(s) == read_slot[o]));
      end
      if (conn.grant_valid[o]) doomed_next[o][write_slot[o]] = grant_dropped[conn.grant_src[o]];
      read_next[o] = pop[o] ? next_slot(read_slot[o]) : read_slot[o];
      count_next[o] = slot_count[o] + COUNT_W'(conn.grant_valid[o]) - COUNT_W'(pop[o]);
      head_src_next[o] = (conn.grant_valid[o] && write_slot[o] == read_next[o]) ?
          conn.grant_src[o] : slot_src[o][read_next[o]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      read_slot <= '0;
      write_slot <= '0;
      slot_count <= '0;
      slot_doomed <= '0;
      started <= '0;
      head_ready_q <= '0;
    end else begin
      slot_doomed <= doomed_next;
      read_slot   <= read_next;
      slot_count  <= count_next;
      for (int o = 0; o < NPORT; o++) begin
        if (conn.grant_valid[o]) write_slot[o] <= next_slot(write_slot[o]);
        if (pop[o]) started[o] <= 1'b0;
        else if (move[o]) started[o] <= 1'b1;
        for (int i = 0; i < NPORT; i++) begin
          head_ready_q[o][i] <= count_next[o] != '0 && !doomed_next[o][read_next[o]]
              && head_src_next[o] == port_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPORT; o++) begin
      if (conn.grant_valid[o]) begin
        slot_src[o][write_slot[o]] <= conn.grant_src[o];
        slot_oq[o][write_slot[o]]  <= conn.grant_oq[o];
      end
    end
  end

  // OUTPUT REGISTERS
  // A grant dropped by a reset input is sent as one empty beat with sop, eop and bad, so the
  // output and the grant count both see the packet end.
  logic [NPORT-1:0] out_valid;
  logic [NPORT-1:0][ROW_W-1:0] out_data;
  logic [NPORT-1:0][ROW_WORDS-1:0] out_wmask;
  logic [NPORT-1:0] out_sop;
  logic [NPORT-1:0] out_eop;
  logic [NPORT-1:0] out_bad;
  logic [NPORT-1:0][CRC32_W-1:0] out_crc;
  port_t [NPORT-1:0] out_port;
  oq_t [NPORT-1:0] out_oq;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      out_valid <= '0;
    end else begin
      out_valid <= move | head_abort;
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPORT; o++) begin
      if (head_abort[o]) begin
        out_data[o]  <= '0;
        out_wmask[o] <= '0;
        out_sop[o]   <= !started[o];
        out_eop[o]   <= 1'b1;
        out_bad[o]   <= 1'b1;
        out_crc[o]   <= '0;
      end else if (move[o]) begin
        out_data[o]  <= head_data[o];
        out_wmask[o] <= head_wmask[o];
        out_sop[o]   <= head_sop[o];
        out_eop[o]   <= head_eop[o];
        out_bad[o]   <= head_bad[o];
        out_crc[o]   <= head_crc[o];
      end
      if (move[o] || head_abort[o]) begin
        out_port[o] <= head_src[o];
        out_oq[o]   <= head_oq[o];
      end
    end
  end

  for (genvar o = 0; o < NPORT; o++) begin : g_out
    assign beat_out[o].valid = out_valid[o];
    assign beat_out[o].data = out_data[o];
    assign beat_out[o].wmask = out_wmask[o];
    assign beat_out[o].sop = out_sop[o];
    assign beat_out[o].eop = out_eop[o];
    assign beat_out[o].bad = out_bad[o];
    assign beat_out[o].crc = out_crc[o];
    assign beat_out[o].port = out_port[o];
    assign beat_out[o].oq = out_oq[o];
  end

  // DONE
  assign conn.done = out_valid & out_eop;

endmodule
