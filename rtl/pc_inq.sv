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
    pc_err_if.src err,
    pc_err_if.src drop_err  // timeout and fence discards
);

  // CHIP RESET
  // Every reset of the unit, its cell buffer included, comes from this flop, so the unit
  // leaves reset a cycle after rst_n rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int CELL_W = IN_CELL_W;

  logic soft_rst;
  logic soft_rst_before;
  logic soft_rst_next;
  logic flush;
  logic flush_before;
  logic [NPORT-1:0] fence_before;

  // CAM
  logic cam_clear;
  logic saq_set_valid;
  logic [SAQ_W-1:0] saq_set_index;
  prefix_t saq_set_prefix;
  logic saq_free_valid;
  logic [SAQ_W-1:0] saq_free_index;
  logic [NSAQ-1:0] lookup_match;
  logic [NSAQ-1:0] saq_valid;
  prefix_t [NSAQ-1:0] saq_prefix;
  prefix_t [1:0][NSAQ-1:0] saq_copy;
  logic [NSAQ-1:0] saq_second;
  logic [NSAQ-1:0] saq_lost;
  logic lost_before;
  logic repair_valid;
  logic [SAQ_W-1:0] repair_index;
  logic lost_valid;
  logic [SAQ_W-1:0] lost_index;

  // SLOT STATE
  logic [NSAQ-1:0] saq_blocked;
  logic [NSAQ-1:0] saq_xoff;
  port_t [NSAQ-1:0] saq_out;
  logic [NPORT-1:0] output_gone;
  logic [NSAQ-1:0] lookup_hold;
  logic alloc_next;
  logic alloc_refused;
  prefix_t refused_prefix;

  // LOOKUP
  logic stage_valid;
  logic [NSAQ-1:0] stage_match;
  logic lookup_refused;
  logic bound_refused;
  logic [SAQ_W-1:0] bound_index;
  logic credit_error;
  route_t enq_route;

  // BUFFER
  logic buf_ready;
  logic buf_srst;
  logic buf_fault;
  logic enq_valid;
  iq_t enq_q;
  logic [NSAQ-1:0] enq_saq;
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
  logic release_valid;
  iq_t release_q;
  logic deq_valid;
  iq_t deq_q;
  logic [CELL_W-1:0] deq_cell;
  logic [NIQ-1:0][CELL_W-1:0] head_cell;
  logic rd_start;
  logic [CELL_W-1:0] rd_cell;
  plen_t rd_len;
  logic rd_discard;
  iq_t rd_q;
  logic rd_start_ready;
  logic rd_valid;
  logic rd_ready;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_WORDS-1:0] rd_wmask;
  logic rd_last;
  logic rd_bad;
  logic [CRC32_W-1:0] rd_crc;
  err_event_t buf_err;
  logic writing;
  iq_t writing_q;

  // BUFFER FLUSH
  logic buf_flush;
  logic side_busy;  // headers refused with the busy bit, no head offered
  logic walk_valid;
  iq_t walk_q;

  // HEADS AND DEQUEUE
  logic grant_take;
  logic grant_drop;
  logic discard_timeout;
  logic discard_fenced;
  logic discard_deq;
  logic discard_busy;
  header_t grant_hdr;
  port_t grant_dest;
  logic [ROUTE_W-TURN_W-1:0] deq_route;  // turn 9 of a stored route is always zero
  plen_t deq_len;
  logic [FSEQ_W-1:0] deq_fseq;
  port_t deq_out;

  // ACCOUNTING
  cell_cnt_t [NSAQ-1:0] saq_cells;  // queued and granted, not yet freed
  logic [NSAQ-1:0] saq_empty;
  logic [NSAQ-1:0] entry_full;
  cell_cnt_t reserved_cells;
  cell_cnt_t avail_cells;  // registered, used for every decision
  cell_cnt_t avail_shown;  // registered, what flow control may promise

  // The unit keeps its own copy of the port reset, loaded from the next state of the register
  // block, so that the reset reaches the beat outputs from a flop. The crossbar takes the
  // beats of the reset cycle itself, and a port-to-port path would not fit the unit budgets.
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      soft_rst <= 1'b0;
      soft_rst_before <= 1'b0;
    end else begin
      soft_rst <= cfg.port_rst_next[PORT];
      soft_rst_before <= soft_rst;
    end
  end

  assign flush = !rst_n_q || soft_rst;
  assign soft_rst_next = rst_n_q && cfg.port_rst_next[PORT];

  // The heads and the header responses see a port reset or a fence from the cycle after it is
  // set, so that no input of the unit reaches one of its outputs. The allocator grants nothing
  // to a port in reset or fenced in that cycle or the next, and the receiver is in reset too.
  always_ff @(posedge clk) begin
    flush_before <= flush;
    if (!rst_n_q) fence_before <= '0;
    else fence_before <= cfg.port_fence;
  end

  // ISOLATION SLOTS
  assign cam_clear   = soft_rst;
  assign output_gone = cfg.port_rst | cfg.port_fence;
  assign lookup_hold = (pkt.hdr_valid ? lookup_match : '0) | (stage_valid ? stage_match : '0);

  pc_inq_iso #(
      .PORT(PORT)
  ) u_iso (
      .clk           (clk),
      .flush         (flush),
      .iso_en        (cfg.iso_en),
      .xoff_cells    (cfg.xoff_cells),
      .xon_cells     (cfg.xon_cells),
      .refresh_cycles(cfg.refresh_cycles),
      .output_gone   (output_gone),
      .notify_valid  (notify.valid),
      .notify_xon    (notify.xon),
      .notify_prefix (notify.prefix),
      .notify_sender (notify.sender),
      .enq_valid     (enq_valid),
      .enq_q         (enq_q),
      .enq_saq       (enq_saq),
      .enq_cells     (enq_cells),
      .bound_refused (bound_refused),
      .bound_index   (bound_index),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .dq_cells      (q_cells[NDQ-1:0]),
      .saq_cells     (saq_cells),
      .saq_empty     (saq_empty),
      .avail_cells   (avail_cells),
      .promised_cells(bufstat.promised_cells),
      .avail_shown   (avail_shown),
      .credit_window (cfg.credit_window),
      .lookup_hold   (lookup_hold),
      .drop_all      (buf_flush),
      .cam_set_valid (saq_set_valid),
      .cam_set_index (saq_set_index),
      .cam_set_prefix(saq_set_prefix),
      .cam_free_valid(saq_free_valid),
      .cam_free_index(saq_free_index),
      .cam_valid     (saq_valid),
      .cam_copy      (saq_copy),
      .cam_second    (saq_second),
      .cam_fault     (saq_lost),
      .saq_out       (saq_out),
      .blocked       (saq_blocked),
      .xoff          (saq_xoff),
      .xoff_req      (bufstat.xoff_req),
      .xoff_xon      (bufstat.xoff_xon),
      .xoff_prefix   (bufstat.xoff_prefix),
      .xoff_ack      (bufstat.xoff_ack),
      .alloc_next    (alloc_next),
      .alloc_refused (alloc_refused),
      .refused_prefix(refused_prefix)
  );

  pc_cam #(
      .N(NSAQ)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n_q),
      .clear       (cam_clear),
      .set_valid   (saq_set_valid),
      .set_index   (saq_set_index),
      .set_prefix  (saq_set_prefix),
      .free_valid  (saq_free_valid),
      .free_index  (saq_free_index),
      .lookup_route(pkt.route_in),
      .lookup_match(lookup_match),
      /* verilator lint_off PINCONNECTEMPTY */
      // The select is made in the second lookup stage from the registered match vector.
      .lookup_hit  (),
      .lookup_index(),
      /* verilator lint_on PINCONNECTEMPTY */
      .entry_valid (saq_valid),
      .entry       (saq_prefix),
      .entry_copy  (saq_copy),
      .entry_second(saq_second),
      .entry_lost  (saq_lost),
      .repair_valid(repair_valid),
      .repair_index(repair_index),
      .lost_valid  (lost_valid),
      .lost_index  (lost_index)
  );

  assign stat.in_saq_valid = saq_valid;
  // A header commits on the match of the cycle before, so an entry lost by then and not freed
  // in that cycle refuses it. The parity checks of the copies stay off the header response.
  always_ff @(posedge clk) begin
    if (flush) begin
      lost_before <= 1'b0;
    end else begin
      lost_before <= 1'b0;
      for (int k = 0; k < NSAQ; k++) begin
        if (saq_valid[k] && saq_lost[k] && !(saq_free_valid && saq_free_index == SAQ_W'(k)))
          lost_before <= 1'b1;
      end
    end
  end

  // LOOKUP AND COMMIT
  // Every header is refused with the busy bit while a CAM entry is lost, because the lookup
  // cannot be trusted until that entry has drained and been freed.
  pc_inq_lookup u_lookup (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .flush         (flush),
      .hdr_valid     (pkt.hdr_valid),
      .hdr           (pkt.hdr),
      .route_in      (pkt.route_in),
      .out_port      (pkt.out_port),
      .lookup_match  (lookup_match),
      .avail_cells   (avail_cells),
      .set_valid     (saq_set_valid),
      .set_index     (saq_set_index),
      .set_prefix    (saq_set_prefix),
      .entry         (saq_prefix),
      .fenced        (fence_before[PORT]),
      .busy          (lost_before || side_busy),
      .entry_full    (entry_full),
      .stage_match   (stage_match),
      .stage_valid   (stage_valid),
      .enq_valid     (enq_valid),
      .enq_q         (enq_q),
      .enq_saq       (enq_saq),
      .enq_hdr       (enq_hdr),
      .enq_route     (enq_route),
      .enq_cells     (enq_cells),
      .refused       (lookup_refused),
      .bound_refused (bound_refused),
      .bound_index   (bound_index),
      .credit_error  (credit_error),
      .hdr_resp_valid(pkt.hdr_resp_valid),
      .hdr_accept    (pkt.hdr_accept),
      .hdr_busy      (pkt.hdr_busy)
  );

  pc_inq_rx u_rx (
      .clk       (clk),
      .flush     (flush || buf_flush),
      .enq_valid (enq_valid),
      .enq_q     (enq_q),
      .enq_len   (enq_hdr.len),
      .data_valid(pkt.data_valid),
      .data      (pkt.data),
      .end_valid (pkt.end_valid),
      .end_bad   (pkt.end_bad),
      .end_crc   (pkt.end_crc),
      .wr_valid  (wr_valid),
      .wr_row    (wr_row),
      .wr_end    (wr_end),
      .wr_bad    (wr_bad),
      .wr_crc    (wr_crc),
      .writing   (writing),
      .writing_q (writing_q)
  );

  // CELL BUFFER
  assign buf_srst = soft_rst || buf_flush;

  pc_cbuf #(
      .CELLS(IN_CELLS),
      .NQ   (NIQ),
      .UNIT (UNIT_INQ)
  ) u_cbuf (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .srst          (buf_srst),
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
      .release_valid (release_valid),
      .release_q     (release_q),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .head_cell     (head_cell),
      .rd_start      (rd_start),
      .rd_cell       (rd_cell),
      .rd_len        (rd_len),
      .rd_discard    (rd_discard),
      .rd_q          (rd_q),
      .rd_start_ready(rd_start_ready),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_row        (rd_row),
      .rd_wmask      (rd_wmask),
      .rd_last       (rd_last),
      .rd_bad        (rd_bad),
      .rd_crc        (rd_crc),
      .fault         (buf_fault),
      .err           (buf_err),
      .residency     (cfg.residency)
  );

  always_comb begin
    deq_cell = '0;
    for (int q = 0; q < NIQ; q++) if (deq_q == iq_t'(q)) deq_cell = head_cell[q];
  end

  // HEADS AND DEQUEUE
  pc_inq_dequeue #(
      .PORT(PORT)
  ) u_dequeue (
      .clk            (clk),
      .rst_n          (rst_n_q),
      .flush          (flush),
      .flush_before   (flush_before),
      .soft_rst       (soft_rst),
      .soft_rst_before(soft_rst_before),
      .port_fence     (cfg.port_fence),
      .hol_timeout    (cfg.hol_timeout),
      .buf_fault      (buf_fault),
      .buf_ready      (buf_ready),
      .buf_head_valid (buf_head_valid),
      .buf_head_hdr   (buf_head_hdr),
      .q_pkts         (q_pkts),
      .enq_valid      (enq_valid),
      .enq_q          (enq_q),
      .writing        (writing),
      .writing_q      (writing_q),
      .wr_end         (wr_end),
      .wr_bad         (wr_bad),
      .discard_busy   (discard_busy),
      .saq_out        (saq_out),
      .saq_blocked    (saq_blocked),
      .saq_xoff       (saq_xoff),
      .saq_set_valid  (saq_set_valid),
      .saq_set_index  (saq_set_index),
      .saq_set_out    (saq_set_prefix.prefix[TURN_W-1:0]),
      .head_valid     (req.head_valid),
      .head_eligible  (req.head_eligible),
      .head_out       (req.head_out),
      .head_route     (req.head_route),
      .head_len       (req.head_len),
      .head_busy      (req.head_busy),
      .grant_valid    (req.grant_valid),
      .grant_q        (req.grant_q),
      .grant_discard  (req.grant_discard),
      .buf_flush      (buf_flush),
      .side_busy      (side_busy),
      .walk_valid     (walk_valid),
      .walk_q         (walk_q),
      .deq_valid      (deq_valid),
      .deq_q          (deq_q),
      .grant_take     (grant_take),
      .grant_drop     (grant_drop),
      .discard_deq    (discard_deq),
      .discard_timeout(discard_timeout),
      .discard_fenced (discard_fenced),
      .grant_hdr      (grant_hdr),
      .grant_dest     (grant_dest),
      .deq_route      (deq_route),
      .deq_len        (deq_len),
      .deq_fseq       (deq_fseq),
      .deq_out        (deq_out),
      .in_drop        (stat.in_drop)
  );

  // TRANSFERS
  pc_inq_xfer #(
      .CELL_W(CELL_W)
  ) u_xfer (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .soft_rst      (soft_rst),
      .soft_rst_next (soft_rst_next),
      .buf_flush     (buf_flush),
      .push_valid    (grant_take && !req.grant_discard),
      .push_cell     (deq_cell),
      .push_hdr      (grant_hdr),
      .push_dest     (grant_dest),
      .push_q        (req.grant_q),
      .discard_push  (discard_deq || grant_drop),
      .discard_cell  (deq_cell),
      .discard_len   (deq_len),
      .discard_q     (deq_q),
      .discard_busy  (discard_busy),
      .rd_start      (rd_start),
      .rd_cell       (rd_cell),
      .rd_len        (rd_len),
      .rd_discard    (rd_discard),
      .rd_q          (rd_q),
      .rd_start_ready(rd_start_ready),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_row        (rd_row),
      .rd_wmask      (rd_wmask),
      .rd_last       (rd_last),
      .rd_bad        (rd_bad),
      .rd_crc        (rd_crc),
      .beat_valid    (beat.valid),
      .beat_ready    (beat.ready),
      .beat_data     (beat.data),
      .beat_wmask    (beat.wmask),
      .beat_sop      (beat.sop),
      .beat_eop      (beat.eop),
      .beat_bad      (beat.bad),
      .beat_crc      (beat.crc),
      .beat_port     (beat.port),
      .xfer_done     (req.xfer_done)
  );

  assign beat.oq = '0;

  // BUFFER ACCOUNTING
  plen_t [NSAQ-1:0] saq_head_len;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) saq_head_len[k] = buf_head_hdr[NDQ+k].len;
  end

  pc_inq_room u_room (
      .clk           (clk),
      .flush         (flush),
      .buf_flush     (buf_flush),
      .buf_ready     (buf_ready),
      .side_busy     (side_busy),
      .hdr_valid     (pkt.hdr_valid),
      .hdr_len       (pkt.hdr.len),
      .stage_valid   (stage_valid),
      .enq_saq       (enq_saq),
      .enq_cells     (enq_cells),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .head_len      (saq_head_len),
      .saq_pkts      (q_pkts[NIQ-1:NDQ]),
      .free_cells    (free_cells),
      .release_valid (release_valid),
      .release_q     (release_q),
      .saq_valid     (saq_valid),
      .saq_set_valid (saq_set_valid),
      .alloc_next    (alloc_next),
      .saq_cells     (saq_cells),
      .saq_empty     (saq_empty),
      .entry_full    (entry_full),
      .reserved_cells(reserved_cells),
      .avail_cells   (avail_cells),
      .avail_shown   (avail_shown)
  );

  assign bufstat.avail_cells = avail_shown;

  // OBSERVATION
  always_comb begin
    obs.in_commit = enq_valid;
    obs.in_commit_q = enq_q;
    obs.in_commit_route = enq_route;
    obs.in_commit_fseq = enq_hdr.fseq;
    obs.in_commit_len = enq_hdr.len;
    obs.in_refuse = lookup_refused;
    obs.in_drop = discard_deq || grant_drop || walk_valid;
    obs.in_drop_q = walk_valid ? walk_q : deq_q;
    obs.in_drop_route = '0;
    obs.in_drop_fseq = '0;
    if (!walk_valid) begin
      obs.in_drop_route = {deq_route, deq_out};
      obs.in_drop_fseq  = deq_fseq;
    end
    obs.in_valid = saq_valid;
    obs.in_prefix = saq_prefix;
    obs.in_blocked = saq_blocked;
    obs.in_xoff = saq_xoff;
    obs.in_lost = saq_lost & saq_valid;
    obs.in_q_cells = q_cells;
    obs.in_reserved = reserved_cells;
  end

  // ERRORS
  pc_inq_events u_events (
      .clk           (clk),
      .flush         (flush),
      .buf_err       (buf_err),
      .repair_valid  (repair_valid),
      .repair_index  (repair_index),
      .lost_valid    (lost_valid),
      .lost_index    (lost_index),
      .timeout_valid (discard_deq && discard_timeout),
      .fence_valid   ((discard_deq && discard_fenced) || grant_drop),
      .drop_q        (deq_q),
      .flush_valid   (buf_flush),
      .credit_error  (credit_error),
      .credit_addr   (ERR_ADDR_W'(avail_cells)),
      .credit_cells  (enq_cells),
      .alloc_refused (alloc_refused),
      .refused_prefix(refused_prefix),
      .ev            (err.ev),
      .drop_ev       (drop_err.ev)
  );

endmodule
