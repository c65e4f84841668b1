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
  localparam int NSLOT = 2;  // packets dequeued and not yet started
  localparam int LOOKAHEAD_WORDS = 4;
  localparam int ORDER_W = 8;  // grant order counts per queue, modulo

  typedef struct packed {
    oq_t q;
    port_t src;
    pkt_cells_t cells;
  } grant_t;

  typedef struct packed {
    route_t route;
    logic [FSEQ_W-1:0] fseq;
  } record_t;

  logic port_reset;
  logic unit_rst;
  logic fenced;

  assign port_reset = cfg.port_rst[PORT];
  assign unit_rst = !rst_n || port_reset;
  assign fenced = cfg.port_fence[PORT];

  // BUFFER FAULT
  // A fault flushes the buffer in the next cycle. The CAM, Xoff state, markers and queue
  // counts are kept, so the word stream and the pick are cleared but the isolation state is not.
  err_event_t cbuf_err;
  logic buffer_fault;
  logic fault_flush;
  logic flush_now;  // the buffer queues are cleared in this cycle
  logic stream_rst;

  logic cbuf_fault;

  assign buffer_fault = cbuf_fault;

  always_ff @(posedge clk) begin
    if (unit_rst) fault_flush <= 1'b0;
    else fault_flush <= buffer_fault;
  end

  assign flush_now  = port_reset || fault_flush;
  assign stream_rst = unit_rst || fault_flush;

  // GRANT ORDER
  // Grants and the crossbar framing are tracked through a port reset, so that packets
  // granted before it are recognized and dropped when they arrive after it.
  grant_t grant_in;
  // verilator lint_off UNUSEDSIGNAL
  // The source of a grant is read by the bound checker only.
  grant_t grant_head;
  // verilator lint_on UNUSEDSIGNAL
  logic grant_push;
  logic grant_pop;
  logic grant_full;
  logic grant_empty;
  logic [GRANT_CNT_W-1:0] grant_count;
  logic [GRANT_CNT_W-1:0] grant_count_next;
  logic [GRANT_CNT_W-1:0] stale_count;  // oldest grants, dropped on arrival
  logic [GRANT_CNT_W-1:0] reset_stale;  // of which made before a port reset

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
      reset_stale <= '0;
    end else begin
      if (flush_now) stale_count <= grant_count_next;
      else if (grant_pop && (stale_count != '0)) stale_count <= stale_count - GRANT_CNT_W'(1);
      if (port_reset) reset_stale <= grant_count_next;
      else if (grant_pop && (reset_stale != '0)) reset_stale <= reset_stale - GRANT_CNT_W'(1);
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
  logic absorb;  // a granted packet dropped on arrival
  logic absorb_counted;  // and counted in its queue, after a buffer fault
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
  assign accept = !flush_now && !packet_stale;
  assign absorb = sop_beat && !accept;
  assign absorb_counted = absorb && !port_reset && (reset_stale == '0);
  assign enq_valid = header_beat && accept;
  assign cancel_valid = cancel_beat && accept;
  assign wr_valid = beat.valid && !beat.sop && in_packet && !dropping && !flush_now;
  assign wr_end = wr_valid && beat.eop;

  // Grants per queue still on their way, without the ones made before a port reset
  logic [NOQ-1:0][GRANT_CNT_W-1:0] queue_pending;
  logic [NOQ-1:0] queue_granted;
  logic [NOQ-1:0] queue_arrived;
  logic [ORDER_W-1:0] cancel_behind;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      queue_granted[q] = grant_push && (room.grant_q == oq_t'(q));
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
  logic [GRANT_CNT_W-1:0] head_pending;

  always_comb begin
    head_pending = '0;
    for (int q = 0; q < NOQ; q++) begin
      if (grant_head.q == oq_t'(q)) head_pending = queue_pending[q];
    end
  end

  assign cancel_behind = ORDER_W'(head_pending - GRANT_CNT_W'(1));

  // The allocator grants into this output only while ready, which follows the buffer with one
  // cycle of delay and falls with the port reset at once. It also stays low while a flush is
  // purged and while a lost CAM entry drains.
  logic purging;
  logic lost_any;

  always_ff @(posedge clk) begin
    if (unit_rst) buffer_ready <= 1'b0;
    else buffer_ready <= cbuf_ready;
  end

  assign room.ready = buffer_ready && !port_reset && !fault_flush && !purging && !lost_any;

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
    if (enq_valid) writing_q <= beat.oq;
  end

  // BUFFER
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

  pc_cbuf #(
      .CELLS(OUT_CELLS),
      .NQ   (NOQ),
      .UNIT (UNIT_OUTQ)
  ) u_cbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (flush_now),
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
      .err           (cbuf_err),
      .fault         (cbuf_fault)
  );

  // BAD FLAGS AND RECORDS PER QUEUED PACKET
  // The records outlive a flush of the buffer, so that every packet lost in it is reported.
  logic [NOQ-1:0] head_bad;
  logic [NOQ-1:0] head_ended;
  record_t [NOQ-1:0] head_record;
  logic purge_pop;
  oq_t purge_q;
  logic [FLAG_CNT_W-1:0] flag_count[NOQ];

  for (genvar q = 0; q < NOQ; q++) begin : g_flags
    localparam int DEPTH = (q == 0) ? NQ_FLAG_DEPTH : SAQ_FLAG_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] count;

    pc_outq_flags #(
        .DEPTH (DEPTH),
        .DATA_W($bits(record_t))
    ) u_flags (
        .clk      (clk),
        .rst      (!rst_n),
        .push     (enq_valid && (beat.oq == oq_t'(q))),
        .push_data({beat_hdr.route, beat_hdr.fseq}),
        .mark     (wr_end && (writing_q == oq_t'(q))),
        .mark_bad (beat.bad),
        .pop      ((deq_valid && (deq_q == oq_t'(q))) || (purge_pop && (purge_q == oq_t'(q)))),
        .head_bad (head_bad[q]),
        .head_data(head_record[q]),
        .count    (count)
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
  logic [NSAQ-1:0] cam_lost;
  logic cam_repair_valid;
  logic [IW-1:0] cam_repair_index;
  logic cam_lost_valid;
  logic [IW-1:0] cam_lost_index;
  logic [NSAQ-1:0] xoff;
  logic [NOVF-1:0] ovf_valid;
  prefix_t [NOVF-1:0] ovf_entry;
  logic ovf_repair_valid;
  logic [$clog2(NOVF)-1:0] ovf_repair_index;
  logic [NOVF-1:0] ovf_lost;
  logic drop_valid;  // a purged or absorbed packet leaves its queue's count
  oq_t drop_q;
  // verilator lint_off UNUSEDSIGNAL
  // The allocator does the output lookup, so this port of the CAM is left unused.
  logic cam_lookup_hit;
  logic [IW-1:0] cam_lookup_index;
  logic [NSAQ-1:0] cam_lookup_match;
  // verilator lint_on UNUSEDSIGNAL
  route_t [NOQ+NSLOT-1:0] head_route;  // queue heads and the start slots
  logic [NOQ+NSLOT-1:0] held;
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
      .entry_lost  (cam_lost),
      .lookup_match(cam_lookup_match),
      .repair_valid(cam_repair_valid),
      .repair_index(cam_repair_index),
      .lost_valid  (cam_lost_valid),
      .lost_index  (cam_lost_index)
  );

  always_ff @(posedge clk) begin
    if (unit_rst) lost_any <= 1'b0;
    else lost_any <= (cam_valid & cam_lost) != '0;
  end

  for (genvar q = 0; q < NOQ; q++) begin : g_route
    assign head_route[q]  = head_hdr[q].route;
    assign queue_empty[q] = (owed[q] == '0) && (flag_count[q] == '0);
  end

  pc_outq_iso #(
      .NROUTE (NOQ + NSLOT),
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
      .drop_valid      (drop_valid),
      .drop_q          (drop_q),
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
      .cam_lost        (cam_lost),
      .cam_change      (room.cam_change),
      .xoff            (xoff),
      .ovf_valid       (ovf_valid),
      .ovf_entry       (ovf_entry),
      .ovf_repair_valid(ovf_repair_valid),
      .ovf_repair_index(ovf_repair_index),
      .ovf_lost        (ovf_lost),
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
      .cam_valid     (cam_valid & ~cam_lost),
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
  // The hold state of a head is known from its second cycle. A new head is picked without it,
  // and the dequeue checks it and cancels a send that is held.
  logic [NOQ-1:0] head_seen;
  logic [NOQ-1:0] fits;
  logic [NOQ-1:0] discard_ok;
  logic [NOQ-1:0] hol_discard;
  logic [NOQ-1:0] send_ok;
  logic [NOQ-1:0] hol_expired;
  logic [NOQ-1:0] in_slot;  // the head of the queue waits in a start slot
  logic pick_allowed;
  logic pick_valid;
  logic [NOQ-1:0] pick_onehot;
  oq_t pick_q;
  logic sel_valid;
  oq_t sel_q;
  logic sel_discard;
  logic sel_hol;
  logic sel_cancel;
  header_t deq_hdr;
  logic out_valid;
  logic out_sop;
  logic out_eop;
  pkt_cells_t out_cells;
  logic sinking;
  plen_t words_left;  // payload words still to load into the output register
  cred_t pending_cells;  // dequeued packets whose header the transmitter has not taken
  logic [ROOM_W-1:0] pending_words;
  cred_t room_cells;
  logic [ROOM_W-1:0] room_words;
  logic [ROOM_W-1:0] words_ahead;
  logic slot_free;

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      head_seen <= '0;
    end else begin
      for (int q = 0; q < NOQ; q++) begin
        head_seen[q] <= head_valid[q] && !(deq_valid && (deq_q == oq_t'(q)));
      end
    end
  end

  // The room left is formed from registers only, so that the late header fields meet one
  // compare on their way to the pick.
  assign room_cells = (pkt.room_cells > pending_cells) ? pkt.room_cells - pending_cells : '0;
  assign room_words = (pkt.room_words > pending_words) ? pkt.room_words - pending_words : '0;

  // A head that times out is discarded unless it can be sent in the same cycle.
  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      fits[q] = (cred_t'(cells_of(head_hdr[q].len)) <= room_cells) &&
          (ROOM_W'(head_hdr[q].len) + ROOM_W'(1) <= room_words);
      send_ok[q] = head_valid[q] && !fenced && !(held[q] && head_seen[q]) && !blocked[q] && fits[q];
      hol_discard[q] = hol_expired[q] && !in_slot[q] && !send_ok[q];
      discard_ok[q] = head_valid[q] && head_seen[q] && head_ended[q]
          && ((head_bad[q] && !blocked[q]) || fenced || hol_discard[q]);
    end
  end

  // The pick runs a few words ahead of the word stream, enough to hide the dequeue and the
  // read start, and no further, so that a packet rarely waits long after its dequeue.
  assign pick_allowed = !sel_valid && slot_free && (words_ahead <= ROOM_W'(LOOKAHEAD_WORDS))
      && !sinking && !flush_now;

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
    if (stream_rst) sel_valid <= 1'b0;
    else sel_valid <= pick_valid;
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      sel_q <= pick_q;
      sel_discard <= |(discard_ok & pick_onehot);
      sel_hol <= |(hol_discard & pick_onehot & ~(head_bad & ~blocked)) && !fenced;
    end
  end

  // DEQUEUE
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
  assign deq_valid = sel_valid && !sel_cancel && !flush_now;
  assign deq_q = sel_q;

  // START SLOTS
  // Dequeued packets wait here for their read start and their header load, both in order.
  // A packet that times out in a slot is dropped there. If its read has started, its rows are
  // read and thrown away, which frees its cells in the usual order.
  typedef struct packed {
    logic [CELL_W-1:0] first;  // first cell, which names the packet
    oq_t q;
    header_t hdr;
  } slot_t;

  slot_t [NSLOT-1:0] slot;
  logic [NSLOT-1:0] slot_valid;
  logic [NSLOT-1:0] slot_discard;
  logic [NSLOT-1:0] slot_drop;  // timed out after the dequeue
  logic [NSLOT-1:0] slot_hol;
  logic [NSLOT-1:0] slot_started;
  logic [NSLOT-1:0] slot_hdr_sent;
  logic [NSLOT-1:0] slot_gone;
  logic [NSLOT-1:0] slot_waiting;  // header still to load
  logic [NSLOT-1:0] slot_done;
  logic slot_old;  // the older valid slot
  logic slot_new;
  logic slot_write;
  logic start_slot;
  logic start_valid;
  logic head_slot;  // next header to load
  logic head_slot_valid;
  logic slot_expire;
  logic discard_start;
  logic out_free;
  logic header_from_deq;
  logic header_from_slot;
  logic header_load;
  logic sink_load;
  header_t load_hdr;
  oq_t load_q;
  slot_t start_entry;
  header_t head_entry_hdr;
  oq_t head_entry_q;

  assign slot_new = !slot_old;
  assign slot_gone = slot_discard | slot_drop;
  assign slot_waiting = slot_valid & ~slot_hdr_sent;
  assign slot_write = slot_valid[slot_old] ? slot_new : slot_old;
  assign slot_free = !slot_valid[slot_old] || !slot_valid[slot_new];

  always_comb begin
    start_slot = slot_old;
    if (slot_valid[slot_old] && slot_started[slot_old]) start_slot = slot_new;
    start_valid = slot_valid[start_slot] && !slot_started[start_slot];
    head_slot   = slot_old;
    if (slot_valid[slot_old] && slot_hdr_sent[slot_old]) head_slot = slot_new;
    head_slot_valid = slot_waiting[head_slot];
    start_entry = slot[start_slot];
    head_entry_hdr = slot[head_slot].hdr;
    head_entry_q = slot[head_slot].q;
  end

  assign rd_start = start_valid && rd_start_ready && !flush_now;
  assign rd_cell = start_entry.first;
  assign rd_len = start_entry.hdr.len;
  assign rd_discard = rd_start && slot_gone[start_slot];
  assign discard_start = rd_discard;

  assign out_free = !out_valid || pkt.ready;
  assign header_from_deq = deq_valid && !sel_discard && (slot_waiting == '0) && (words_left == '0)
      && out_free && !sinking;
  assign header_from_slot = head_slot_valid && !slot_gone[head_slot] && (words_left == '0)
      && out_free && !held[NOQ+32'(head_slot)] && !flush_now && !sinking;
  assign header_load = header_from_deq || header_from_slot;
  assign sink_load = head_slot_valid && slot_drop[head_slot] && !slot_discard[head_slot]
      && slot_started[head_slot] && (words_left == '0) && !sinking && !flush_now;
  assign load_hdr = header_from_deq ? deq_hdr : head_entry_hdr;
  assign load_q = header_from_deq ? sel_q : head_entry_q;
  assign slot_expire = head_slot_valid && !slot_gone[head_slot] && hol_expired[head_entry_q]
      && !header_from_slot && !flush_now;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_done[s] = slot_valid[s] && ((rd_start && (start_slot == 1'(s)) && slot_gone[s])
          || ((slot_started[s] || (rd_start && (start_slot == 1'(s)))) && (slot_hdr_sent[s]
          || ((header_from_slot || sink_load) && (head_slot == 1'(s))))));
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rst) begin
      slot_valid <= '0;
      slot_old   <= 1'b0;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (deq_valid && (slot_write == 1'(s))) slot_valid[s] <= 1'b1;
        else if (slot_done[s]) slot_valid[s] <= 1'b0;
      end
      if (slot_done[slot_old] && (slot_valid[slot_new] || deq_valid)) slot_old <= slot_new;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLOT; s++) begin
      if (deq_valid && (slot_write == 1'(s))) begin
        slot[s] <= '{first: deq_cell, q: sel_q, hdr: deq_hdr};
        slot_discard[s] <= sel_discard;
        slot_drop[s] <= 1'b0;
        slot_hol[s] <= sel_hol;
        slot_started[s] <= 1'b0;
        slot_hdr_sent[s] <= header_from_deq;
      end else begin
        if (rd_start && (start_slot == 1'(s))) slot_started[s] <= 1'b1;
        if ((header_from_slot || sink_load) && (head_slot == 1'(s))) slot_hdr_sent[s] <= 1'b1;
        if (slot_expire && (head_slot == 1'(s))) begin
          slot_drop[s] <= 1'b1;
          slot_hol[s]  <= 1'b1;
        end
      end
    end
  end

  // The hold state of a slot is computed from the route it will hold in the next cycle, so it
  // is valid from the cycle after the dequeue.
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot_route
    logic loading;

    assign loading = deq_valid && (slot_write == 1'(s));
    assign head_route[NOQ+s] = loading ? deq_hdr.route : slot[s].hdr.route;
  end

  // ROOM AND LOOKAHEAD
  always_comb begin
    pending_cells = (out_valid && out_sop) ? cred_t'(out_cells) : '0;
    pending_words = (out_valid && out_sop) ? ROOM_W'(words_left) + ROOM_W'(1) : '0;
    words_ahead   = ROOM_W'(words_left);
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_waiting[s] && !slot_gone[s]) begin
        pending_cells = pending_cells + cred_t'(cells_of(slot[s].hdr.len));
        pending_words = pending_words + ROOM_W'(slot[s].hdr.len) + ROOM_W'(1);
        words_ahead   = words_ahead + ROOM_W'(slot[s].hdr.len) + ROOM_W'(1);
      end
    end
  end

  // HEAD-OF-QUEUE TIMERS
  logic [NOQ-1:0] hol_present;
  logic [NOQ-1:0] hol_restart;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      in_slot[q] = 1'b0;
      for (int s = 0; s < NSLOT; s++) begin
        in_slot[q] |= slot_waiting[s] && !slot_gone[s] && (slot[s].q == oq_t'(q));
      end
      hol_present[q] = head_valid[q] || in_slot[q];
      hol_restart[q] = (deq_valid && (deq_q == oq_t'(q))) || (header_load && (load_q == oq_t'(q)))
          || (slot_expire && (head_entry_q == oq_t'(q))) || flush_now;
    end
  end

  pc_outq_hol #(
      .NQ(NOQ)
  ) u_hol (
      .clk    (clk),
      .rst    (unit_rst),
      .timeout(cfg.hol_timeout),
      .present(hol_present),
      .restart(hol_restart),
      .expired(hol_expired)
  );

  // WORD STREAM
  // After a buffer fault the packet being sent is completed with zero words and ends bad.
  logic word_index;
  logic row_done;
  logic payload_load;
  logic sink_word;
  logic sink_end;
  logic padding;
  logic [WORD_W-1:0] out_data;
  logic out_bad;
  logic [CRC32_W-1:0] out_crc;
  oq_t cur_q;
  pkt_cells_t cur_cells;
  record_t cur_record;
  logic cur_open;  // header loaded, last word not yet taken
  oq_t sink_q;
  pkt_cells_t sink_cells;
  record_t sink_record;
  logic word_taken;

  assign row_done = word_index || (words_left == plen_t'(1));
  assign payload_load = (words_left != '0) && !sinking && (rd_valid || padding) && out_free
      && !flush_now;
  assign sink_word = sinking && (words_left != '0) && rd_valid && !flush_now;
  assign sink_end = sink_word && (words_left == plen_t'(1));
  // A row offered in the flush cycle is taken and thrown away, so that no handshake is left
  // open across the flush.
  assign rd_ready = (((payload_load && !padding) || sink_word) && row_done)
      || (flush_now && rd_valid);

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= '0;
      word_index <= 1'b0;
    end else if (fault_flush && sinking) begin
      words_left <= '0;
      if (pkt.ready) out_valid <= 1'b0;
    end else if (header_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b1;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= load_hdr.len;
      word_index <= 1'b0;
    end else if (sink_load) begin
      words_left <= head_entry_hdr.len;
      word_index <= 1'b0;
      if (pkt.ready) out_valid <= 1'b0;
    end else if (payload_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b0;
      out_eop <= (words_left == plen_t'(1));
      out_bad <= (words_left == plen_t'(1)) && (rd_bad || padding);
      words_left <= words_left - plen_t'(1);
      word_index <= !row_done;
    end else if (sink_word) begin
      words_left <= words_left - plen_t'(1);
      word_index <= !row_done;
      if (pkt.ready) out_valid <= 1'b0;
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
      cur_record <= '{route: load_hdr.route, fseq: load_hdr.fseq};
    end else if (payload_load) begin
      out_data <= padding ? '0 : word_index ? rd_row[ROW_W-1:WORD_W] : rd_row[WORD_W-1:0];
      out_crc  <= padding ? '0 : rd_crc;
    end
  end

  always_ff @(posedge clk) begin
    if (sink_load) begin
      sink_q <= head_entry_q;
      sink_cells <= cells_of(head_entry_hdr.len);
      sink_record <= '{route: head_entry_hdr.route, fseq: head_entry_hdr.fseq};
    end
  end

  always_ff @(posedge clk) begin
    if (unit_rst) sinking <= 1'b0;
    else if (fault_flush || sink_end) sinking <= 1'b0;
    else if (sink_load) sinking <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (unit_rst) padding <= 1'b0;
    else if (fault_flush && (words_left != '0) && !sinking) padding <= 1'b1;
    else if (payload_load && (words_left == plen_t'(1))) padding <= 1'b0;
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
    if (unit_rst) cur_open <= 1'b0;
    else if (header_load) cur_open <= 1'b1;
    else if (word_taken && out_eop) cur_open <= 1'b0;
  end

  // FREED CELLS
  // A packet whose cells were moved to the flush count by a buffer fault does not free them
  // again when its last word is taken.
  logic stream_free;
  logic out_condemned;
  // verilator lint_off UNUSEDSIGNAL
  // The flush count is compared with the allocator's count by the bound checker only.
  cell_cnt_t [NOQ-1:0] flush;
  // verilator lint_on UNUSEDSIGNAL

  assign stream_free = word_taken && out_eop && !out_condemned;

  always_ff @(posedge clk) begin
    if (unit_rst) out_condemned <= 1'b0;
    else if (fault_flush && ((out_valid && !(word_taken && out_eop)) || (words_left != '0)))
      out_condemned <= 1'b1;
    else if (word_taken && out_eop) out_condemned <= 1'b0;
  end

  pc_outq_free u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_now    (flush_now),
      .grant_valid  (room.grant_valid),
      .grant_q      (room.grant_q),
      .grant_cells  (room.grant_cells),
      .stream_free  (stream_free),
      .stream_q     (cur_q),
      .stream_cells (cur_cells),
      .sink_free    (sink_end),
      .sink_q       (sink_q),
      .sink_cells   (sink_cells),
      .discard_free (discard_start),
      .discard_q    (start_entry.q),
      .discard_cells(cells_of(start_entry.hdr.len)),
      .cancel_free  (cancel_valid),
      .cancel_q     (grant_head.q),
      .cancel_cells (grant_head.cells),
      .free_valid   (room.free_valid),
      .free_q       (room.free_q),
      .free_cells   (room.free_cells),
      .owed         (owed),
      .flush        (flush)
  );

  // DROP REPORTS
  logic [NSLOT-1:0] slot_lost;
  oq_t [NSLOT-1:0] slot_lost_q;
  record_t [NSLOT-1:0] slot_lost_record;
  logic [NOQ-1:0] record_left;
  logic report_valid;
  logic report_counted;
  oq_t report_q;
  record_t report_record;
  logic hol_valid;
  oq_t hol_q;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_lost[s] = slot_waiting[s];
      slot_lost_q[s] = slot[s].q;
      slot_lost_record[s] = '{route: slot[s].hdr.route, fseq: slot[s].hdr.fseq};
    end
    for (int q = 0; q < NOQ; q++) record_left[q] = flag_count[q] != '0;
  end

  pc_outq_purge #(
      .NSLOT(NSLOT)
  ) u_purge (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush_now     (flush_now),
      .fault_flush   (fault_flush),
      .port_reset    (port_reset),
      .absorb        (absorb),
      .absorb_header (header_beat),
      .absorb_counted(absorb_counted),
      .absorb_q      (grant_head.q),
      .absorb_record ({beat_hdr.route, beat_hdr.fseq}),
      .discard_start (discard_start),
      .discard_hol   (slot_hol[start_slot]),
      .discard_q     (start_entry.q),
      .discard_record({start_entry.hdr.route, start_entry.hdr.fseq}),
      .sink_end      (sink_end),
      .sink_q        (sink_q),
      .sink_record   (sink_record),
      .cur_lost      (port_reset ? (cur_open || sinking) : ((words_left != '0) && !padding)),
      .cur_q         (sinking ? sink_q : cur_q),
      .cur_record    (sinking ? sink_record : cur_record),
      .slot_lost     (slot_lost),
      .slot_q        (slot_lost_q),
      .slot_record   (slot_lost_record),
      .record_left   (record_left),
      .head_record   (head_record),
      .purging       (purging),
      .purge_pop     (purge_pop),
      .purge_q       (purge_q),
      .drop_valid    (drop_valid),
      .drop_q        (drop_q),
      .hol_valid     (hol_valid),
      .hol_q         (hol_q),
      .report_valid  (report_valid),
      .report_counted(report_counted),
      .report_q      (report_q),
      .report_record (report_record)
  );

  assign stat.out_drop = report_counted;
  assign obs.out_drop = report_valid;
  assign obs.out_drop_q = report_q;
  assign obs.out_drop_route = report_record.route;
  assign obs.out_drop_fseq = report_record.fseq;

  // OBSERVED STATE
  assign obs.out_valid = cam_valid;
  assign obs.out_prefix = cam_entry;
  assign obs.out_blocked = blocked[NOQ-1:1];
  assign obs.out_xoff = xoff;
  assign obs.out_lost = cam_lost & cam_valid;
  assign obs.ovf_valid = ovf_valid;
  assign obs.ovf_prefix = ovf_entry;
  assign obs.out_q_cells = owed;

  // ERRORS
  pc_outq_err u_err (
      .clk             (clk),
      .rst_n           (rst_n),
      .cbuf_err        (cbuf_err),
      .cam_repair_valid(cam_repair_valid),
      .cam_repair_index(cam_repair_index),
      .cam_lost_valid  (cam_lost_valid),
      .cam_lost_index  (cam_lost_index),
      .ovf_repair_valid(ovf_repair_valid),
      .ovf_repair_index(ovf_repair_index),
      .ovf_lost        (ovf_lost),
      .refused_valid   (overflow_refused),
      .refused_addr    (ERR_ADDR_W'(cam_set_prefix.prefix)),
      .hol_valid       (hol_valid),
      .hol_q           (hol_q),
      .flush_valid     (fault_flush),
      .ev              (err.ev)
  );

endmodule
