// Output queues of one port, from the crossbar to the link transmitter.
module pc_outq
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_beat_if.dst beat,
    pc_room_if.outq room,
    pc_txpkt_if.outq pkt,
    pc_linkctl_if.outq ctl,
    pc_notify_if.src notify,
    pc_stat_if.outq stat,
    pc_obs_if.outq obs,
    pc_err_if.src err
);

  localparam int CELL_W = $clog2(OUT_CELLS);
  localparam int IW = $clog2(NSAQ);
  localparam int GRANT_DEPTH = 8;  // twice the crossbar's pending grants
  localparam int GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int NQ_FLAG_DEPTH = OUT_NQ_ALLOW_CELLS;  // a packet has at least one cell
  localparam int SAQ_FLAG_DEPTH = OUT_SAQ_ALLOW_CELLS;
  localparam int FLAG_CNT_W = $clog2(NQ_FLAG_DEPTH + 1);
  localparam int ROOM_W = REPLAY_W + 1;
  localparam int PICK_AHEAD_WORDS = 2;
  localparam int ORDER_W = 8;  // grant order counts per queue, modulo

  typedef struct packed {
    oq_t q;
    port_t src;
    pkt_cells_t cells;
  } grant_t;

  logic port_reset;
  logic unit_rst;
  logic fenced;

  assign port_reset = cfg.port_rst[PORT];
  assign unit_rst = !rst_n || port_reset;
  assign fenced = cfg.port_fence[PORT];

  // GRANT ORDER
  // Grants and the crossbar framing are tracked through a port reset, so that packets
  // granted before it are recognized and dropped when they arrive after it.
  grant_t grant_in;
  // verilator lint_off UNUSEDSIGNAL
  // The source of a grant is checked against its header beat by the bound checker.
  grant_t grant_head;
  // verilator lint_on UNUSEDSIGNAL
  logic grant_push;
  logic grant_pop;
  logic grant_full;
  logic grant_empty;
  logic [GRANT_CNT_W-1:0] grant_count;
  logic [GRANT_CNT_W-1:0] grant_count_next;
  logic [GRANT_CNT_W-1:0] stale_count;

  assign grant_in = '{q: room.grant_q, src: room.grant_src, cells: room.grant_cells};
  assign grant_push = room.grant_valid && !grant_full;
  assign grant_pop = beat.valid && beat.sop && !grant_empty;
  assign grant_count_next = grant_count + GRANT_CNT_W'(grant_push) - GRANT_CNT_W'(grant_pop);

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
    end else if (port_reset) begin
      stale_count <= grant_count_next;
    end else if (grant_pop && (stale_count != '0)) begin
      stale_count <= stale_count - GRANT_CNT_W'(1);
    end
  end

  // ARRIVAL
  // A grant cancelled at its input arrives as one beat with sop and eop. It carries nothing and
  // leaves its queue at once.
  header_t beat_hdr;
  logic sop_beat;
  logic header_beat;
  logic cancel_beat;
  logic in_packet;
  logic dropping;
  logic packet_stale;
  logic cbuf_ready;
  logic buffer_ready;
  logic accept;
  logic cancel_valid;
  logic enq_valid;
  logic wr_valid;
  logic wr_end;
  logic writing;
  oq_t writing_q;

  assign beat.ready = 1'b1;
  assign beat_hdr = header_t'(beat.data[WORD_W-1:0]);
  assign sop_beat = beat.valid && beat.sop;
  assign header_beat = sop_beat && !beat.eop;
  assign cancel_beat = sop_beat && beat.eop;
  assign packet_stale = (stale_count != '0);
  assign accept = !port_reset && !packet_stale;
  assign enq_valid = header_beat && accept;
  assign cancel_valid = cancel_beat && accept;
  assign wr_valid = beat.valid && !beat.sop && in_packet && !dropping && !port_reset;
  assign wr_end = wr_valid && beat.eop;

  // Grants per queue still on their way, without the ones made before a port reset
  logic [NOQ-1:0][GRANT_CNT_W-1:0] queue_pending;
  logic [NOQ-1:0] queue_granted;
  logic [NOQ-1:0] queue_arrived;
  logic [ORDER_W-1:0] cancel_behind;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      queue_granted[q] = grant_push && (room.grant_q == oq_t'(q));
      queue_arrived[q] = sop_beat && accept && (grant_head.q == oq_t'(q));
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
  logic [GRANT_CNT_W-1:0] head_pending;

  always_comb begin
    head_pending = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (grant_head.q == oq_t'(q)) head_pending = queue_pending[q];
    end
  end

  assign cancel_behind = ORDER_W'(head_pending - GRANT_CNT_W'(1));

  // The allocator grants into this output only while ready, which follows the buffer with one
  // cycle of delay and falls with the port reset at once.
  always_ff @(posedge clk) begin
    if (unit_rst) buffer_ready <= 1'b0;
    else buffer_ready <= cbuf_ready;
  end

  assign room.ready = buffer_ready && !port_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      dropping  <= 1'b0;
    end else if (header_beat) begin
      in_packet <= 1'b1;
      dropping  <= !accept;
    end else if (beat.valid && beat.eop) begin
      in_packet <= 1'b0;
      dropping  <= 1'b0;
    end else if (port_reset && in_packet) begin
      dropping <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      writing <= 1'b0;
    end else if (enq_valid) begin
      writing <= 1'b1;
    end else if (wr_end) begin
      writing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) writing_q <= beat.oq;
  end

  // BUFFER
  header_t nxt_hdr;  // packet dequeued and waiting to start
  logic [NOQ-1:0] head_valid;
  header_t [NOQ-1:0] head_hdr;
  // verilator lint_off UNUSEDSIGNAL
  // Buffer counts, the row mask and the last flag are read by the bound checker only.
  cell_cnt_t [NOQ-1:0] queue_cells;
  cell_cnt_t [NOQ-1:0] queue_pkts;
  cell_cnt_t buffer_free_cells;
  logic [ROW_WORDS-1:0] rd_wmask;
  logic rd_last;
  // verilator lint_on UNUSEDSIGNAL
  logic deq_valid;
  oq_t deq_q;
  logic [CELL_W-1:0] deq_cell;
  logic rd_start;
  logic [CELL_W-1:0] rd_cell;
  plen_t rd_len;
  logic rd_discard;
  logic rd_start_ready;
  logic rd_valid;
  logic rd_ready;
  logic [ROW_W-1:0] rd_row;
  logic rd_bad;
  logic [CRC32_W-1:0] rd_crc;
  err_event_t cbuf_err;

  pc_cbuf #(
      .CELLS(OUT_CELLS),
      .NQ   (NOQ),
      .UNIT (UNIT_OUTQ)
  ) u_cbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (port_reset),
      .ready         (cbuf_ready),
      .enq_valid     (enq_valid),
      .enq_q         (beat.oq),
      .enq_hdr       (beat_hdr),
      .wr_valid      (wr_valid),
      .wr_row        (beat.data),
      .wr_end        (wr_end),
      .wr_bad        (beat.bad),
      .wr_crc        (beat.crc),
      .head_valid    (head_valid),
      .head_hdr      (head_hdr),
      .q_cells       (queue_cells),
      .q_pkts        (queue_pkts),
      .free_cells    (buffer_free_cells),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .deq_cell      (deq_cell),
      .rd_start      (rd_start),
      .rd_cell       (rd_cell),
      .rd_len        (rd_len),
      .rd_discard    (rd_discard),
      .rd_start_ready(rd_start_ready),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_row        (rd_row),
      .rd_wmask      (rd_wmask),
      .rd_last       (rd_last),
      .rd_bad        (rd_bad),
      .rd_crc        (rd_crc),
      .err           (cbuf_err)
  );

  // BAD FLAGS PER QUEUED PACKET
  logic [NOQ-1:0] head_bad;
  logic [NOQ-1:0] head_ended;
  // verilator lint_off UNUSEDSIGNAL
  // Compared with the buffer's packet counts by the bound checker.
  logic [FLAG_CNT_W-1:0] flag_count[NOQ];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar q = 0; q < NOQ; q++) begin : g_flags
    localparam int DEPTH = (q == 0) ? NQ_FLAG_DEPTH : SAQ_FLAG_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] count;

    pc_outq_flags #(
        .DEPTH(DEPTH)
    ) u_flags (
        .clk     (clk),
        .rst     (unit_rst),
        .push    (enq_valid && (beat.oq == oq_t'(q))),
        .mark    (wr_end && (writing_q == oq_t'(q))),
        .mark_bad(beat.bad),
        .pop     (deq_valid && (deq_q == oq_t'(q))),
        .head_bad(head_bad[q]),
        .count   (count)
    );

    assign flag_count[q] = FLAG_CNT_W'(count);
    assign head_ended[q] = !(writing && (writing_q == oq_t'(q)) && (count == 1));
  end

  // ISOLATION QUEUES
  logic cam_set_valid;
  logic [IW-1:0] cam_set_index;
  prefix_t cam_set_prefix;
  logic cam_free_valid;
  logic [IW-1:0] cam_free_index;
  logic [NSAQ-1:0] cam_valid;
  prefix_t [NSAQ-1:0] cam_entry;
  logic [NSAQ-1:0] cam_parity;
  logic [NSAQ-1:0] cam_parity_q;
  // verilator lint_off UNUSEDSIGNAL
  // The allocator does the output lookup, so this port of the CAM is left unused.
  logic cam_lookup_hit;
  logic [IW-1:0] cam_lookup_index;
  // verilator lint_on UNUSEDSIGNAL
  route_t [NOQ:0] head_route;  // queue heads and the packet waiting to start
  logic [NOQ:0] held;
  logic [NOQ-1:0] blocked;
  logic [NOQ-1:0] queue_empty;
  logic [NSAQ-1:0] notify_busy;
  logic overflow_refused;
  cell_cnt_t [NOQ-1:0] owed;

  pc_cam #(
      .N(NSAQ)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (port_reset),
      .set_valid   (cam_set_valid),
      .set_index   (cam_set_index),
      .set_prefix  (cam_set_prefix),
      .free_valid  (cam_free_valid),
      .free_index  (cam_free_index),
      .lookup_route(beat_hdr.route),
      .lookup_hit  (cam_lookup_hit),
      .lookup_index(cam_lookup_index),
      .entry_valid (cam_valid),
      .entry       (cam_entry),
      .entry_lost  (cam_parity),
      .lookup_match(),
      .repair_valid(),
      .repair_index(),
      .lost_valid  (),
      .lost_index  ()
  );

  for (genvar q = 0; q < NOQ; q++) begin : g_route
    assign head_route[q]  = head_hdr[q].route;
    assign queue_empty[q] = (owed[q] == '0);
  end

  assign head_route[NOQ] = nxt_hdr.route;

  pc_outq_iso #(
      .NROUTE (NOQ + 1),
      .COUNT_W(ORDER_W)
  ) u_iso (
      .clk             (clk),
      .rst             (unit_rst),
      .iso_en          (cfg.iso_en),
      .refresh_cycles  (cfg.refresh_cycles),
      .cw_valid        (ctl.cw_valid),
      .cw_type         (ctl.cw_type),
      .cw_body         (ctl.cw_body[BODY_PLEN_LSB+PLEN_TURNS_W-1:0]),
      .grant_valid     (room.grant_valid),
      .grant_q         (room.grant_q),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .cancel_valid    (cancel_valid),
      .cancel_q        (grant_head.q),
      .cancel_behind   (cancel_behind),
      .queue_empty     (queue_empty),
      .notify_busy     (notify_busy),
      .cam_set_valid   (cam_set_valid),
      .cam_set_index   (cam_set_index),
      .cam_set_prefix  (cam_set_prefix),
      .cam_free_valid  (cam_free_valid),
      .cam_free_index  (cam_free_index),
      .cam_valid       (cam_valid),
      .cam_entry       (cam_entry),
      .cam_change      (room.cam_change),
      .head_route      (head_route),
      .held            (held),
      .blocked         (blocked),
      .overflow_refused(overflow_refused)
  );

  assign room.cam_valid = cam_valid;
  assign room.cam_entry = cam_entry;
  assign stat.out_saq_valid = cam_valid;

  pc_outq_notify #(
      .PORT(PORT)
  ) u_notify (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_rst      (port_reset),
      .out_xoff_cells(cfg.out_xoff_cells),
      .out_xon_cells (cfg.out_xon_cells),
      .cam_valid     (cam_valid),
      .cam_entry     (cam_entry),
      .saq_cells     (owed[NOQ-1:1]),
      .grant_valid   (room.grant_valid),
      .grant_q       (room.grant_q),
      .grant_src     (room.grant_src),
      .busy          (notify_busy),
      .req_valid     (notify.valid),
      .req_ready     (notify.ready),
      .req_xon       (notify.xon),
      .req_prefix    (notify.prefix),
      .req_sender    (notify.sender)
  );

  // HEAD SELECT
  // A head is eligible only if it was already the head in the previous cycle, because the
  // registered hold state was computed from that header.
  logic [NOQ-1:0] head_seen;
  logic [NOQ-1:0] head_ready;
  logic [NOQ-1:0] fits;
  logic [NOQ-1:0] discard_ok;
  logic [NOQ-1:0] send_ok;
  logic pick_allowed;
  logic pick_valid;
  logic [NOQ-1:0] pick_onehot;
  oq_t pick_q;
  logic sel_valid;
  oq_t sel_q;
  logic sel_discard;
  logic sel_cancel;
  header_t deq_hdr;
  logic out_valid;
  logic out_sop;
  logic out_eop;
  logic sop_taken;
  logic nxt_valid;
  plen_t words_left;  // payload words still to load into the output register

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      head_seen <= '0;
    end else begin
      for (int q = 0; q < NOQ; q++) begin
        head_seen[q] <= head_valid[q] && !(deq_valid && (deq_q == oq_t'(q)));
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      head_ready[q] = head_valid[q] && head_seen[q];
      fits[q] = (cred_t'(cells_of(head_hdr[q].len)) <= pkt.room_cells) &&
          (ROOM_W'(head_hdr[q].len) + ROOM_W'(1) <= pkt.room_words);
      discard_ok[q] = head_ready[q] && head_ended[q] && ((head_bad[q] && !blocked[q]) || fenced);
      send_ok[q] = head_ready[q] && !fenced && !held[q] && !blocked[q] && fits[q];
    end
  end

  // One packet at a time: the next pick waits until the previous header has been taken and
  // the transmitter's room reflects it. It also waits for the end of the packet being sent,
  // so that a packet leaves its queue at most a few cycles before its header is offered.
  assign pick_allowed = !sel_valid && !nxt_valid && !(out_valid && out_sop) && !sop_taken
      && (words_left <= plen_t'(PICK_AHEAD_WORDS)) && !port_reset;

  pc_rr_arb #(
      .N(NOQ)
  ) u_pick (
      .clk        (clk),
      .rst_n      (!unit_rst),
      .request    ((discard_ok | send_ok) & {NOQ{pick_allowed}}),
      .advance    (pick_valid),
      .grant_valid(pick_valid),
      .grant      (pick_onehot),
      .grant_index(pick_q)
  );

  always_ff @(posedge clk) begin
    if (unit_rst) sel_valid <= 1'b0;
    else sel_valid <= pick_valid;
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      sel_q <= pick_q;
      sel_discard <= |(discard_ok & pick_onehot);
    end
  end

  // DEQUEUE
  // A send is cancelled if its head became held in the cycle after the pick.
  logic sel_held;
  logic sel_blocked;

  always_comb begin
    sel_held = 1'b0;
    sel_blocked = 1'b0;
    deq_hdr = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (sel_q == oq_t'(q)) begin
        sel_held = held[q];
        sel_blocked = blocked[q];
        deq_hdr = head_hdr[q];
      end
    end
  end

  assign sel_cancel = !sel_discard && (sel_held || sel_blocked || fenced);
  assign deq_valid = sel_valid && !sel_cancel && !port_reset;
  assign deq_q = sel_q;

  // PACKET BEING STARTED
  logic [CELL_W-1:0] nxt_cell;
  oq_t nxt_q;
  logic nxt_discard;
  logic nxt_started;
  logic nxt_hdr_sent;
  logic nxt_settled;
  logic start_taken;
  logic nxt_done;
  logic out_free;
  logic header_from_deq;
  logic header_from_nxt;
  logic header_load;
  header_t load_hdr;
  oq_t load_q;

  assign rd_start = nxt_valid && !nxt_started && rd_start_ready && !port_reset;
  assign rd_cell = nxt_cell;
  assign rd_len = nxt_hdr.len;
  assign rd_discard = rd_start && nxt_discard;
  assign start_taken = rd_start;

  assign out_free = !out_valid || pkt.ready;
  assign header_from_deq = deq_valid && !sel_discard && (words_left == '0) && out_free;
  // A packet already dequeued still waits while its route is in Xoff. Its hold state is
  // valid from the second cycle after the dequeue.
  assign header_from_nxt = nxt_valid && !nxt_discard && !nxt_hdr_sent && (words_left == '0)
      && out_free && nxt_settled && !held[NOQ] && !port_reset;
  assign header_load = header_from_deq || header_from_nxt;
  assign load_hdr = header_from_deq ? deq_hdr : nxt_hdr;
  assign load_q = header_from_deq ? sel_q : nxt_q;
  assign nxt_done = (nxt_started || start_taken) && (nxt_discard || nxt_hdr_sent || header_from_nxt);

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      nxt_valid <= 1'b0;
      nxt_started <= 1'b0;
      nxt_hdr_sent <= 1'b0;
    end else if (deq_valid) begin
      nxt_valid <= 1'b1;
      nxt_started <= 1'b0;
      nxt_hdr_sent <= header_from_deq;
    end else begin
      if (nxt_done) nxt_valid <= 1'b0;
      if (start_taken) nxt_started <= 1'b1;
      if (header_from_nxt) nxt_hdr_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_rst) nxt_settled <= 1'b0;
    else nxt_settled <= nxt_valid && !deq_valid;
  end

  always_ff @(posedge clk) begin
    if (deq_valid) begin
      nxt_cell <= deq_cell;
      nxt_q <= sel_q;
      nxt_hdr <= deq_hdr;
      nxt_discard <= sel_discard;
    end
  end

  // WORD STREAM
  logic word_index;
  logic row_done;
  logic payload_load;
  logic [WORD_W-1:0] out_data;
  logic out_bad;
  logic [CRC32_W-1:0] out_crc;
  pkt_cells_t out_cells;
  oq_t cur_q;
  pkt_cells_t cur_cells;
  logic word_taken;

  assign row_done = word_index || (words_left == plen_t'(1));
  assign payload_load = (words_left != '0) && rd_valid && out_free && !port_reset;
  assign rd_ready = payload_load && row_done;

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= '0;
      word_index <= 1'b0;
    end else if (header_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b1;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= load_hdr.len;
      word_index <= 1'b0;
    end else if (payload_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b0;
      out_eop <= (words_left == plen_t'(1));
      out_bad <= (words_left == plen_t'(1)) && rd_bad;
      words_left <= words_left - plen_t'(1);
      word_index <= !row_done;
    end else if (pkt.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_load) begin
      out_data <= load_hdr;
      out_cells <= cells_of(load_hdr.len);
      out_crc <= '0;
      cur_q <= load_q;
      cur_cells <= cells_of(load_hdr.len);
    end else if (payload_load) begin
      out_data <= word_index ? rd_row[ROW_W-1:WORD_W] : rd_row[WORD_W-1:0];
      out_crc  <= rd_crc;
    end
  end

  // A port reset flushes the packet being sent together with the transmitter's own copy, so
  // nothing is offered while it lasts and the next packet starts from its header.
  assign pkt.valid = out_valid && !port_reset;
  assign pkt.data = out_data;
  assign pkt.sop = out_sop;
  assign pkt.cells = out_cells;
  assign pkt.eop = out_eop;
  assign pkt.bad = out_bad;
  assign pkt.crc = out_crc;
  assign word_taken = pkt.valid && pkt.ready;

  always_ff @(posedge clk) begin
    if (unit_rst) sop_taken <= 1'b0;
    else sop_taken <= word_taken && out_sop;
  end

  // FREED CELLS
  // The allocator's count of every queue is mirrored here. A port reset moves it all to
  // the flush count, which is returned in events of up to eight cells when the port is idle.
  logic stream_free;
  logic discard_free;
  logic discard_deferred;
  logic cancel_free;
  logic cancel_deferred;
  logic engine_free;
  oq_t engine_free_q;
  pkt_cells_t engine_free_cells;
  logic flush_found;
  oq_t flush_q;
  pkt_cells_t flush_cells;
  logic flush_take;
  cell_cnt_t [NOQ-1:0] flush;
  cell_cnt_t [NOQ-1:0] owed_next;
  logic free_valid;
  oq_t free_q;
  pkt_cells_t free_cells;

  // A discard or a cancelled grant that meets the end of a sent packet returns its cells
  // through the flush count.
  assign stream_free = word_taken && out_eop;
  assign discard_free = start_taken && nxt_discard;
  assign discard_deferred = discard_free && stream_free;
  assign engine_free = stream_free || discard_free;
  assign cancel_free = cancel_valid && !engine_free;
  assign cancel_deferred = cancel_valid && engine_free;
  assign engine_free_q = stream_free ? cur_q : nxt_q;
  assign engine_free_cells = stream_free ? cur_cells : cells_of(nxt_hdr.len);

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

  assign flush_take = flush_found && !engine_free && !cancel_valid;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      owed_next[q] = owed[q];
      if (room.grant_valid && (room.grant_q == oq_t'(q))) begin
        owed_next[q] = owed_next[q] + cell_cnt_t'(room.grant_cells);
      end
      if (free_valid && (free_q == oq_t'(q))) begin
        owed_next[q] = owed_next[q] - cell_cnt_t'(free_cells);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed  <= '0;
      flush <= '0;
    end else begin
      owed <= owed_next;
      for (int q = 0; q < NOQ; q++) begin
        if (port_reset) begin
          flush[q] <= owed_next[q]
              - ((flush_take && (flush_q == oq_t'(q))) ? cell_cnt_t'(flush_cells) : '0);
        end else begin
          flush[q] <= flush[q]
              + ((cancel_deferred && (grant_head.q == oq_t'(q))) ? cell_cnt_t'(grant_head.cells)
              : '0)
              + ((discard_deferred && (nxt_q == oq_t'(q))) ? cell_cnt_t'(cells_of(nxt_hdr.len)) :
              '0) - ((flush_take && (flush_q == oq_t'(q))) ? cell_cnt_t'(flush_cells) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= engine_free || cancel_valid || flush_take;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_free) begin
      free_q <= engine_free_q;
      free_cells <= engine_free_cells;
    end else if (cancel_free) begin
      free_q <= grant_head.q;
      free_cells <= grant_head.cells;
    end else if (flush_take) begin
      free_q <= flush_q;
      free_cells <= flush_cells;
    end
  end

  assign room.free_valid = free_valid;
  assign room.free_q = free_q;
  assign room.free_cells = free_cells;

  // STATISTICS AND ERRORS
  logic [NSAQ-1:0] parity_new;
  logic [IW-1:0] parity_index;
  err_event_t err_next;
  err_event_t err_q;

  always_ff @(posedge clk) begin
    if (unit_rst) stat.out_drop <= 1'b0;
    else stat.out_drop <= discard_free;
  end

  assign parity_new = cam_parity & ~cam_parity_q;

  always_comb begin
    parity_index = '0;
    for (int k = NSAQ - 1; k >= 0; k--) begin
      if (parity_new[k]) parity_index = IW'(k);
    end
  end

  always_comb begin
    err_next = '0;
    if (cbuf_err.valid) begin
      err_next = cbuf_err;
    end else if (parity_new != '0) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_CAM_PARITY;
      err_next.unit  = UNIT_OUTQ;
      err_next.addr  = ERR_ADDR_W'(parity_index);
    end else if (overflow_refused) begin
      err_next.valid = 1'b1;
      err_next.code  = ERR_ALLOC_REFUSED;
      err_next.unit  = UNIT_OUTQ;
      err_next.addr  = ERR_ADDR_W'(cam_set_prefix.prefix);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_parity_q <= '0;
      err_q <= '0;
    end else begin
      cam_parity_q <= cam_parity;
      err_q <= err_next;
    end
  end

  assign err.ev = err_q;

endmodule
