// Input queues of one port: detection and isolation queues in one cell buffer.
module pc_inq
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_rxpkt_if.inq pkt,
    pc_req_if.inq req,
    pc_beat_if.src beat,
    pc_bufstat_if.inq bufstat,
    pc_notify_if.sink notify,
    pc_stat_if.inq stat,
    pc_obs_if.inq obs,
    pc_err_if.src err
);

  localparam int CELL_W = IN_CELL_W;
  localparam int HOLD_CYCLES = 2;  // dequeue to next head from the buffer
  localparam int HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam int FENCE_SETTLE = 8;  // covers the allocator's requests in flight
  localparam int FENCE_W = $clog2(FENCE_SETTLE + 1);

  logic soft_rst;
  logic flush;

  // CAM
  logic cam_clear;
  logic saq_set_valid;
  logic [SAQ_W-1:0] saq_set_index;
  prefix_t saq_set_prefix;
  logic saq_free_valid;
  logic [SAQ_W-1:0] saq_free_index;
  logic lookup_hit;
  logic [SAQ_W-1:0] lookup_index;
  logic [NSAQ-1:0] saq_valid;
  prefix_t [NSAQ-1:0] saq_prefix;
  logic [NSAQ-1:0] parity_error;

  // SLOT STATE
  logic [NSAQ-1:0] saq_blocked;
  logic [NSAQ-1:0] saq_xoff;
  logic [NPORT-1:0] output_gone;
  logic bound_full;
  logic lookup_busy;
  logic bound_refused;
  logic alloc_refused;
  prefix_t refused_prefix;
  logic refused_pending;
  prefix_t refused_pending_prefix;
  logic refused_sent;

  // BUFFER
  logic buf_ready;
  logic enq_valid;
  iq_t enq_q;
  header_t enq_hdr;
  pkt_cells_t enq_cells;
  logic wr_valid;
  logic [ROW_W-1:0] wr_row;
  logic wr_end;
  logic wr_bad;
  logic [CRC32_W-1:0] wr_crc;
  logic [NIQ-1:0] buf_head_valid;
  header_t [NIQ-1:0] buf_head_hdr;
  cell_cnt_t [NIQ-1:0] q_cells;
  cell_cnt_t [NIQ-1:0] q_pkts;
  cell_cnt_t free_cells;
  logic deq_valid;
  iq_t deq_q;
  logic [CELL_W-1:0] deq_cell;
  logic rd_start;
  logic [CELL_W-1:0] rd_cell;
  plen_t rd_len;
  logic rd_discard;
  logic rd_start_ready;
  logic rd_valid;
  logic rd_ready;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_WORDS-1:0] rd_wmask;
  logic rd_last;
  logic rd_bad;
  logic [CRC32_W-1:0] rd_crc;
  err_event_t buf_err;

  // RECEIVE
  iq_t lookup_q;
  cell_cnt_t room_cells;
  logic credit_error;
  logic writing;
  iq_t writing_q;

  // HEADS AND DEQUEUE
  port_t [NIQ-1:0] queue_out;
  logic [NIQ-1:0][HOLD_W-1:0] head_hold;
  logic [NIQ-1:0] head_ready;
  logic grant_take;
  logic [NPORT-1:0][FENCE_W-1:0] fence_age;
  logic [NPORT-1:0] fence_settled;
  logic [NIQ-1:0] discard_candidate;
  logic discard_found;
  iq_t discard_q;
  logic discard_deq;
  logic discard_busy;

  // ACCOUNTING
  cell_cnt_t used_cells;
  pkt_cells_t xfer_freed;
  iq_t xfer_freed_q;
  pkt_cells_t discard_freed;
  iq_t discard_freed_q;
  cell_cnt_t [NSAQ-1:0] granted_cells;  // granted or discarded, not yet freed
  cell_cnt_t [NSAQ-1:0] saq_cells;
  logic [NSAQ-1:0] saq_empty;
  cell_cnt_t [NSAQ-1:0] reserve_left;
  cell_cnt_t reserved_cells;
  cell_cnt_t avail_now;  // from this cycle's counts
  cell_cnt_t avail_taken;
  cell_cnt_t avail_cells;  // registered, used for every decision

  // ERRORS
  logic [NSAQ-1:0] parity_reported;
  logic [NSAQ-1:0] parity_new;
  logic [SAQ_W-1:0] parity_index;
  logic parity_pending;
  logic [SAQ_W-1:0] parity_pending_index;
  logic credit_pending;
  logic parity_sent;
  logic credit_sent;
  err_event_t event_next;
  logic [ERR_ADDR_W-1:0] credit_addr;
  logic [ERR_SYND_W-1:0] credit_syndrome;

  assign soft_rst = cfg.port_rst[PORT];
  assign flush = !rst_n || soft_rst;

  // ISOLATION SLOTS
  assign cam_clear = soft_rst;
  assign output_gone = cfg.port_rst | cfg.port_fence;

  pc_inq_iso #(
      .PORT(PORT)
  ) u_iso (
      .clk           (clk),
      .flush         (flush),
      .iso_en        (cfg.iso_en),
      .xoff_cells    (cfg.xoff_cells),
      .xon_cells     (cfg.xon_cells),
      .refresh_cycles(cfg.refresh_cycles),
      .credit_window (cfg.credit_window),
      .output_gone   (output_gone),
      .notify_valid  (notify.valid),
      .notify_xon    (notify.xon),
      .notify_prefix (notify.prefix),
      .notify_sender (notify.sender),
      .enq_valid     (enq_valid),
      .enq_q         (enq_q),
      .enq_cells     (enq_cells),
      .bound_refused (bound_refused),
      .bound_index   (lookup_index),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .dq_cells      (q_cells[NDQ-1:0]),
      .saq_cells     (saq_cells),
      .saq_empty     (saq_empty),
      .avail_cells   (avail_cells),
      .cam_set_valid (saq_set_valid),
      .cam_set_index (saq_set_index),
      .cam_set_prefix(saq_set_prefix),
      .cam_free_valid(saq_free_valid),
      .cam_free_index(saq_free_index),
      .cam_valid     (saq_valid),
      .cam_entry     (saq_prefix),
      .cam_fault     (parity_error),
      .blocked       (saq_blocked),
      .xoff          (saq_xoff),
      .xoff_req      (bufstat.xoff_req),
      .xoff_xon      (bufstat.xoff_xon),
      .xoff_prefix   (bufstat.xoff_prefix),
      .xoff_ack      (bufstat.xoff_ack),
      .alloc_refused (alloc_refused),
      .refused_prefix(refused_prefix)
  );

  pc_cam #(
      .N(NSAQ)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cam_clear),
      .set_valid   (saq_set_valid),
      .set_index   (saq_set_index),
      .set_prefix  (saq_set_prefix),
      .free_valid  (saq_free_valid),
      .free_index  (saq_free_index),
      .lookup_route(pkt.route_in),
      .lookup_hit  (lookup_hit),
      .lookup_index(lookup_index),
      .entry_valid (saq_valid),
      .entry       (saq_prefix),
      .entry_lost  (parity_error),
      .lookup_match(),
      .repair_valid(),
      .repair_index(),
      .lost_valid  (),
      .lost_index  ()
  );

  assign stat.in_saq_valid = saq_valid;

  // LOOKUP AND COMMIT
  assign lookup_q = lookup_hit ? iq_t'(IQ_SAQ_BASE + int'(lookup_index)) : iq_t'(pkt.out_port);
  assign room_cells = lookup_hit ? avail_cells + reserve_left[lookup_index] : avail_cells;

  // A packet that would take its SAQ past the bound is refused with the busy bit, and so is
  // every header while a CAM entry has a parity fault, because the lookup cannot be trusted.
  assign bound_full = lookup_hit
      && (saq_cells[lookup_index] + cell_cnt_t'(enq_cells)) > cell_cnt_t'(SAQ_BOUND_CELLS);
  assign lookup_busy = bound_full || (parity_error != '0);
  assign bound_refused = pkt.hdr_valid && !flush && !cfg.port_fence[PORT] && bound_full;

  pc_inq_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .hdr_valid     (pkt.hdr_valid),
      .hdr           (pkt.hdr),
      .lookup_q      (lookup_q),
      .room_cells    (room_cells),
      .fenced        (cfg.port_fence[PORT]),
      .busy          (lookup_busy),
      .hdr_resp_valid(pkt.hdr_resp_valid),
      .hdr_accept    (pkt.hdr_accept),
      .hdr_busy      (pkt.hdr_busy),
      .credit_error  (credit_error),
      .data_valid    (pkt.data_valid),
      .data          (pkt.data),
      .end_valid     (pkt.end_valid),
      .end_bad       (pkt.end_bad),
      .end_crc       (pkt.end_crc),
      .enq_valid     (enq_valid),
      .enq_q         (enq_q),
      .enq_hdr       (enq_hdr),
      .enq_cells     (enq_cells),
      .wr_valid      (wr_valid),
      .wr_row        (wr_row),
      .wr_end        (wr_end),
      .wr_bad        (wr_bad),
      .wr_crc        (wr_crc),
      .writing       (writing),
      .writing_q     (writing_q)
  );

  // CELL BUFFER
  pc_cbuf #(
      .CELLS(IN_CELLS),
      .NQ   (NIQ),
      .UNIT (UNIT_INQ)
  ) u_cbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .srst          (soft_rst),
      .ready         (buf_ready),
      .enq_valid     (enq_valid),
      .enq_q         (enq_q),
      .enq_hdr       (enq_hdr),
      .wr_valid      (wr_valid),
      .wr_row        (wr_row),
      .wr_end        (wr_end),
      .wr_bad        (wr_bad),
      .wr_crc        (wr_crc),
      .head_valid    (buf_head_valid),
      .head_hdr      (buf_head_hdr),
      .q_cells       (q_cells),
      .q_pkts        (q_pkts),
      .free_cells    (free_cells),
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
      .err           (buf_err)
  );

  // HEADS
  // A dequeued queue shows no head for HOLD_CYCLES while the buffer fetches the next one.
  always_comb begin
    for (int q = 0; q < NIQ; q++) begin
      if (q < NDQ) begin
        queue_out[q] = port_t'(q);
      end else begin
        queue_out[q] = saq_prefix[q-NDQ].prefix[TURN_W-1:0];
      end
      head_ready[q] = buf_head_valid[q] && (head_hold[q] == '0);
      req.head_valid[q] = !flush && head_ready[q] && !cfg.port_fence[queue_out[q]];
      req.head_out[q] = queue_out[q];
      req.head_route[q] = buf_head_hdr[q].route;
      req.head_len[q] = buf_head_hdr[q].len;
      req.head_eligible[q] = (q < NDQ) || !(saq_blocked[q-NDQ] || saq_xoff[q-NDQ]);
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      head_hold <= '0;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        if (deq_valid && deq_q == iq_t'(q)) begin
          head_hold[q] <= HOLD_W'(HOLD_CYCLES);
        end else if (head_hold[q] != '0) begin
          head_hold[q] <= head_hold[q] - HOLD_W'(1);
        end
      end
    end
  end

  // FENCED OUTPUTS
  // Heads for a fenced output are hidden at once but discarded only after FENCE_SETTLE cycles,
  // so a grant already in the allocator's pipeline still finds its packet.
  always_ff @(posedge clk) begin
    if (flush) begin
      fence_age <= '0;
    end else begin
      for (int o = 0; o < NPORT; o++) begin
        if (!cfg.port_fence[o]) begin
          fence_age[o] <= '0;
        end else if (!fence_settled[o]) begin
          fence_age[o] <= fence_age[o] + FENCE_W'(1);
        end
      end
    end
  end

  // The packet still being written is left alone until its trailer is in.
  always_comb begin
    discard_found = 1'b0;
    discard_q = '0;
    for (int o = 0; o < NPORT; o++) begin
      fence_settled[o] = fence_age[o] == FENCE_W'(FENCE_SETTLE);
    end
    for (int q = 0; q < NIQ; q++) begin
      discard_candidate[q] = head_ready[q] && fence_settled[queue_out[q]]
          && !(writing && writing_q == iq_t'(q) && q_pkts[q] == cell_cnt_t'(1));
    end
    for (int q = NIQ - 1; q >= 0; q--) begin
      if (discard_candidate[q]) begin
        discard_found = 1'b1;
        discard_q = iq_t'(q);
      end
    end
  end

  // SELECTED QUEUES
  // Each queue is picked by comparison, so a number past the last queue reads nothing.
  header_t grant_hdr;
  port_t   grant_dest;
  plen_t   discard_len;
  plen_t   deq_len;

  always_comb begin
    grant_hdr = '0;
    grant_dest = '0;
    discard_len = '0;
    deq_len = '0;
    for (int q = 0; q < NIQ; q++) begin
      if (req.grant_q == iq_t'(q)) begin
        grant_hdr  = buf_head_hdr[q];
        grant_dest = queue_out[q];
      end
      if (discard_q == iq_t'(q)) discard_len = buf_head_hdr[q].len;
      if (deq_q == iq_t'(q)) deq_len = buf_head_hdr[q].len;
    end
  end

  // DEQUEUE
  assign grant_take = req.grant_valid && !flush;
  assign discard_deq = discard_found && !grant_take && !discard_busy && !flush;
  assign deq_valid = grant_take || discard_deq;
  assign deq_q = grant_take ? req.grant_q : discard_q;

  always_ff @(posedge clk) begin
    if (flush) begin
      stat.in_drop <= 1'b0;
    end else begin
      stat.in_drop <= discard_deq;
    end
  end

  // TRANSFERS
  pc_inq_xfer #(
      .CELL_W(CELL_W)
  ) u_xfer (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_rst       (soft_rst),
      .push_valid     (req.grant_valid),
      .push_cell      (deq_cell),
      .push_hdr       (grant_hdr),
      .push_dest      (grant_dest),
      .push_q         (req.grant_q),
      .discard_push   (discard_deq),
      .discard_cell   (deq_cell),
      .discard_len    (discard_len),
      .discard_q      (discard_q),
      .discard_busy   (discard_busy),
      .rd_start       (rd_start),
      .rd_cell        (rd_cell),
      .rd_len         (rd_len),
      .rd_discard     (rd_discard),
      .rd_start_ready (rd_start_ready),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_row         (rd_row),
      .rd_wmask       (rd_wmask),
      .rd_last        (rd_last),
      .rd_bad         (rd_bad),
      .rd_crc         (rd_crc),
      .xfer_freed     (xfer_freed),
      .xfer_freed_q   (xfer_freed_q),
      .discard_freed  (discard_freed),
      .discard_freed_q(discard_freed_q),
      .beat_valid     (beat.valid),
      .beat_ready     (beat.ready),
      .beat_data      (beat.data),
      .beat_wmask     (beat.wmask),
      .beat_sop       (beat.sop),
      .beat_eop       (beat.eop),
      .beat_bad       (beat.bad),
      .beat_crc       (beat.crc),
      .beat_port      (beat.port),
      .xfer_done      (req.xfer_done)
  );

  assign beat.oq = '0;

  // BUFFER ACCOUNTING
  // A packet holds all its cells from its commit until its last row is read or it is discarded.
  always_ff @(posedge clk) begin
    if (flush) begin
      used_cells <= '0;
    end else begin
      used_cells <= used_cells + (enq_valid ? cell_cnt_t'(enq_cells) : '0)
          - cell_cnt_t'(xfer_freed) - cell_cnt_t'(discard_freed);
    end
  end

  // SAQ CELLS
  // A SAQ keeps the cells of its granted packets until they are freed, so its reserve covers
  // them and they are not counted twice in the available cells.
  always_ff @(posedge clk) begin
    if (flush) begin
      granted_cells <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        granted_cells[k] <= granted_cells[k]
            + ((deq_valid && deq_q == iq_t'(IQ_SAQ_BASE + k)) ? cell_cnt_t'(cells_of(deq_len)) :
            '0) - ((xfer_freed_q == iq_t'(IQ_SAQ_BASE + k)) ? cell_cnt_t'(xfer_freed) : '0) -
            ((discard_freed_q == iq_t'(IQ_SAQ_BASE + k)) ? cell_cnt_t'(discard_freed) : '0);
      end
    end
  end

  always_comb begin
    reserved_cells = '0;
    for (int k = 0; k < NSAQ; k++) begin
      saq_cells[k] = q_cells[NDQ+k] + granted_cells[k];
      saq_empty[k] = q_pkts[NDQ+k] == '0 && granted_cells[k] == '0;
      reserve_left[k] = '0;
      if (saq_valid[k] && saq_cells[k] < cell_cnt_t'(SAQ_BOUND_CELLS)) begin
        reserve_left[k] = cell_cnt_t'(SAQ_BOUND_CELLS) - saq_cells[k];
      end
      reserved_cells = reserved_cells + reserve_left[k];
    end
  end

  // The buffer's own free count also bounds the figure, in case it frees cells later than here.
  always_comb begin
    cell_cnt_t by_count;
    cell_cnt_t by_buffer;
    by_count  = cell_cnt_t'(IN_CELLS) - used_cells;
    by_count  = (by_count > reserved_cells) ? by_count - reserved_cells : '0;
    by_buffer = (free_cells > reserved_cells) ? free_cells - reserved_cells : '0;
    avail_now = !buf_ready ? '0 : (by_buffer < by_count) ? by_buffer : by_count;
  end

  // AVAILABLE CELLS REGISTER
  // Flow control raises its received count in the cycle after a header, so the register takes
  // the header's cells and a new SAQ's reserve off at once. Otherwise the limit would run ahead
  // of the buffer for one cycle. A refused header is taken off too and comes back a cycle later.
  assign avail_taken = ((pkt.hdr_valid && !flush) ? cell_cnt_t'(cells_of(
      pkt.hdr.len
  )) : '0) + (saq_set_valid ? cell_cnt_t'(SAQ_BOUND_CELLS) : '0);

  always_ff @(posedge clk) begin
    if (flush) begin
      avail_cells <= '0;
    end else begin
      avail_cells <= (avail_now > avail_taken) ? avail_now - avail_taken : '0;
    end
  end

  assign bufstat.avail_cells = avail_cells;

  // ERRORS
  // Buffer events go out at once. A CAM parity or credit event waits in its own register while
  // the buffer reports, and each bad CAM entry is reported once.
  always_comb begin
    parity_new   = parity_error & ~parity_reported;
    parity_index = '0;
    for (int k = NSAQ - 1; k >= 0; k--) begin
      if (parity_new[k]) parity_index = SAQ_W'(k);
    end
  end

  always_comb begin
    event_next = '0;
    if (buf_err.valid) begin
      event_next = buf_err;
    end else if (parity_pending) begin
      event_next.valid = 1'b1;
      event_next.code  = ERR_CAM_PARITY;
      event_next.unit  = UNIT_INQ;
      event_next.addr  = ERR_ADDR_W'(parity_pending_index);
    end else if (credit_pending) begin
      event_next.valid = 1'b1;
      event_next.code = ERR_CREDIT;
      event_next.unit = UNIT_INQ;
      event_next.addr = credit_addr;
      event_next.syndrome = credit_syndrome;
    end else if (refused_pending) begin
      event_next.valid = 1'b1;
      event_next.code = ERR_ALLOC_REFUSED;
      event_next.unit = UNIT_INQ;
      event_next.addr = ERR_ADDR_W'(refused_pending_prefix.prefix);
      event_next.syndrome = ERR_SYND_W'(refused_pending_prefix.len);
    end
  end

  assign parity_sent  = !buf_err.valid && parity_pending;
  assign credit_sent  = !buf_err.valid && !parity_pending && credit_pending;
  assign refused_sent = !buf_err.valid && !parity_pending && !credit_pending && refused_pending;

  always_ff @(posedge clk) begin
    if (flush) begin
      parity_reported <= '0;
      parity_pending <= 1'b0;
      credit_pending <= 1'b0;
      refused_pending <= 1'b0;
      err.ev <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        if (!saq_valid[k] || (saq_set_valid && saq_set_index == SAQ_W'(k))) begin
          parity_reported[k] <= 1'b0;
        end
      end
      if (parity_sent) begin
        parity_pending <= 1'b0;
      end else if (parity_new != '0) begin
        parity_pending <= 1'b1;
        parity_reported[parity_index] <= 1'b1;
      end
      credit_pending <= credit_error || (credit_pending && !credit_sent);
      refused_pending <= alloc_refused || (refused_pending && !refused_sent);
      err.ev <= event_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!parity_pending && parity_new != '0) parity_pending_index <= parity_index;
    if (credit_error) begin
      credit_addr <= ERR_ADDR_W'(avail_cells);
      credit_syndrome <= ERR_SYND_W'(enq_cells);
    end
    if (alloc_refused && (refused_sent || !refused_pending))
      refused_pending_prefix <= refused_prefix;
  end

endmodule
