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
    pc_err_if.src err,
    pc_err_if.src drop_err  // timeout and fence discards
);

  // CHIP RESET
  // Every reset of the unit, its cell buffer included, comes from this flop, so the unit
  // leaves reset a cycle after rst_n rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int CELL_W = $clog2(OUT_CELLS);
  localparam int IW = $clog2(NSAQ);
  localparam int NSLOT = 2;  // packets dequeued and not yet started
  localparam int ORDER_W = 8;  // grant order counts per queue, modulo
  localparam int RECORD_W = ROUTE_W + FSEQ_W;  // route, then flow sequence

  logic port_reset;
  logic unit_rst;
  logic fenced;

  // The soft reset applies a cycle after the register block shows it, because the allocator
  // withdraws its grants against the registered flag. A grant in the flag's first cycle then
  // lands before the reset, like any other grant made ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n_q) port_reset <= 1'b0;
    else port_reset <= cfg.port_rst[PORT];
  end

  assign unit_rst = !rst_n_q || port_reset;
  assign fenced   = cfg.port_fence[PORT];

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

  // GRANTS AND ARRIVALS
  header_t beat_hdr;
  oq_t grant_head_q;
  pkt_cells_t grant_head_cells;
  logic [ORDER_W-1:0] cancel_behind;
  logic header_beat;
  logic absorb;
  logic absorb_counted;
  logic cancel_valid;

  assign beat.ready = 1'b1;
  assign beat_hdr   = header_t'(beat.data[WORD_W-1:0]);

  // BUFFER READY
  // The allocator grants into this output only while ready, which follows the buffer with one
  // cycle of delay. It falls with the port reset and with a buffer fault, a cycle before the
  // flush, so a grant that the allocator decides on it never meets the flush cycle. It also
  // stays low while a flush is purged and while a lost CAM entry drains.
  // verilator lint_off UNUSEDSIGNAL
  logic purging;  // read by the bound checker only
  // verilator lint_on UNUSEDSIGNAL
  logic purging_next;
  logic cbuf_ready;
  logic ready_q;

  // BUFFER AND FLAGS
  logic [NOQ-1:0] head_valid;
  header_t [NOQ-1:0] head_hdr;
  logic deq_valid;
  oq_t deq_q;
  logic [CELL_W-1:0] deq_cell;
  logic rd_start;
  logic [CELL_W-1:0] rd_cell;
  plen_t rd_len;
  logic rd_discard;
  oq_t rd_q;
  logic rd_start_ready;
  logic rd_valid;
  logic rd_ready;
  logic [ROW_W-1:0] rd_row;
  logic rd_bad;
  logic [CRC32_W-1:0] rd_crc;
  logic [NOQ-1:0] head_bad;
  logic [NOQ-1:0] head_ended;
  logic [NOQ-1:0][RECORD_W-1:0] head_record;
  logic [NOQ-1:0] record_left;
  logic purge_pop;
  oq_t purge_q;
  logic release_valid;
  oq_t release_q;

  pc_outq_store #(
      .ORDER_W(ORDER_W)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n_q),
      .unit_rst        (unit_rst),
      .stream_rst      (stream_rst),
      .port_reset      (port_reset),
      .flush_now       (flush_now),
      .residency       (cfg.residency),
      .grant_valid     (room.grant_valid),
      .grant_q         (room.grant_q),
      .grant_src       (room.grant_src),
      .grant_cells     (room.grant_cells),
      .beat_valid      (beat.valid),
      .beat_sop        (beat.sop),
      .beat_eop        (beat.eop),
      .beat_oq         (beat.oq),
      .beat_data       (beat.data),
      .beat_bad        (beat.bad),
      .beat_crc        (beat.crc),
      .beat_hdr        (beat_hdr),
      .grant_head_q    (grant_head_q),
      .grant_head_cells(grant_head_cells),
      .cancel_behind   (cancel_behind),
      .header_beat     (header_beat),
      .absorb          (absorb),
      .absorb_counted  (absorb_counted),
      .cancel_valid    (cancel_valid),
      .cbuf_ready      (cbuf_ready),
      .head_valid      (head_valid),
      .head_hdr        (head_hdr),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .deq_cell        (deq_cell),
      .rd_start        (rd_start),
      .rd_cell         (rd_cell),
      .rd_len          (rd_len),
      .rd_discard      (rd_discard),
      .rd_q            (rd_q),
      .rd_start_ready  (rd_start_ready),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_row          (rd_row),
      .rd_bad          (rd_bad),
      .rd_crc          (rd_crc),
      .release_valid   (release_valid),
      .release_q       (release_q),
      .cbuf_err        (cbuf_err),
      .cbuf_fault      (cbuf_fault),
      .purge_pop       (purge_pop),
      .purge_q         (purge_q),
      .head_bad        (head_bad),
      .head_ended      (head_ended),
      .head_record     (head_record),
      .record_left     (record_left)
  );

  // ISOLATION QUEUES
  logic [NSAQ-1:0] cam_valid;
  prefix_t [NSAQ-1:0] cam_entry;
  logic [NSAQ-1:0] cam_lost;
  prefix_t [NSAQ-1:0] room_entry;  // entries as the allocator reads them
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
  logic overflow_refused;
  logic [ERR_ADDR_W-1:0] refused_addr;
  logic drop_valid;  // a purged or absorbed packet leaves its queue's count
  oq_t drop_q;
  route_t [NOQ+NSLOT-1:0] head_route;  // queue heads and the start slots
  logic [NOQ+NSLOT-1:0] held;
  logic [NOQ-1:0] blocked;
  logic [NOQ-1:0] queue_empty;
  cell_cnt_t [NOQ-1:0] owed;

  for (genvar q = 0; q < NOQ; q++) begin : g_route
    assign head_route[q]  = head_hdr[q].route;
    assign queue_empty[q] = (owed[q] == '0) && !record_left[q];
  end

  pc_outq_saq #(
      .PORT   (PORT),
      .NROUTE (NOQ + NSLOT),
      .COUNT_W(ORDER_W)
  ) u_saq (
      .clk             (clk),
      .rst_n           (rst_n_q),
      .unit_rst        (unit_rst),
      .port_reset      (port_reset),
      .iso_en          (cfg.iso_en),
      .refresh_cycles  (cfg.refresh_cycles),
      .out_xoff_cells  (cfg.out_xoff_cells),
      .out_xon_cells   (cfg.out_xon_cells),
      .cw_valid        (ctl.cw_valid),
      .cw_type         (ctl.cw_type),
      .cw_body         (ctl.cw_body[BODY_PLEN_LSB+PLEN_TURNS_W-1:0]),
      .grant_valid     (room.grant_valid),
      .grant_q         (room.grant_q),
      .grant_src       (room.grant_src),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .drop_valid      (drop_valid),
      .drop_q          (drop_q),
      .cancel_valid    (cancel_valid),
      .cancel_q        (grant_head_q),
      .cancel_behind   (cancel_behind),
      .queue_empty     (queue_empty),
      .saq_cells       (owed[NOQ-1:1]),
      .cam_valid       (cam_valid),
      .cam_entry       (cam_entry),
      .cam_lost        (cam_lost),
      .room_entry      (room_entry),
      .cam_change      (room.cam_change),
      .refused_addr    (refused_addr),
      .cam_repair_valid(cam_repair_valid),
      .cam_repair_index(cam_repair_index),
      .cam_lost_valid  (cam_lost_valid),
      .cam_lost_index  (cam_lost_index),
      .xoff            (xoff),
      .ovf_valid       (ovf_valid),
      .ovf_entry       (ovf_entry),
      .ovf_repair_valid(ovf_repair_valid),
      .ovf_repair_index(ovf_repair_index),
      .ovf_lost        (ovf_lost),
      .overflow_refused(overflow_refused),
      .head_route      (head_route),
      .held            (held),
      .blocked         (blocked),
      .req_valid       (notify.valid),
      .req_ready       (notify.ready),
      .req_xon         (notify.xon),
      .req_prefix      (notify.prefix),
      .req_sender      (notify.sender)
  );

  // Every term of ready but the buffer fault is registered in one flop from its next value,
  // because the output budget of the port leaves a single gate behind the clock tree.
  always_ff @(posedge clk) begin
    ready_q <= !unit_rst && cbuf_ready && !cfg.port_rst[PORT] && !buffer_fault && !purging_next
        && (cam_valid & cam_lost) == '0;
  end

  assign room.ready = ready_q && !buffer_fault;
  assign room.cam_valid = cam_valid;
  assign room.cam_entry = room_entry;
  assign stat.out_saq_valid = cam_valid;

  // HEAD SELECT AND START SLOTS
  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads which heads are past their first cycle and which have timed out.
  logic [NOQ-1:0] head_seen;
  logic [NOQ-1:0] hol_expired;
  // verilator lint_on UNUSEDSIGNAL
  logic sinking;
  logic header_load;
  oq_t load_q;
  oq_t entry_q;
  logic discard_start;
  logic discard_hol;
  logic discard_fenced;
  oq_t discard_q;
  logic [RECORD_W-1:0] discard_record;
  header_t load_hdr;
  logic sink_load;
  plen_t entry_len;
  logic [RECORD_W-1:0] entry_record;
  logic [NSLOT-1:0] slot_lost;
  oq_t [NSLOT-1:0] slot_lost_q;
  logic [NSLOT-1:0][RECORD_W-1:0] slot_lost_record;
  logic out_valid;
  logic out_sop;
  logic out_free;
  pkt_cells_t out_cells;
  plen_t words_left;

  pc_outq_dequeue #(
      .NSLOT(NSLOT)
  ) u_dequeue (
      .clk             (clk),
      .unit_rst        (unit_rst),
      .stream_rst      (stream_rst),
      .flush_now       (flush_now),
      .fenced          (fenced),
      .head_valid      (head_valid),
      .head_hdr        (head_hdr),
      .head_bad        (head_bad),
      .head_ended      (head_ended),
      .held            (held),
      .blocked         (blocked),
      .head_seen       (head_seen),
      .slot_route      (head_route[NOQ+:NSLOT]),
      .hol_timeout     (cfg.hol_timeout),
      .hol_expired     (hol_expired),
      .pkt_room_cells  (pkt.room_cells),
      .pkt_room_words  (pkt.room_words),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .deq_cell        (deq_cell),
      .rd_start_ready  (rd_start_ready),
      .rd_start        (rd_start),
      .rd_cell         (rd_cell),
      .rd_len          (rd_len),
      .rd_discard      (rd_discard),
      .discard_hol     (discard_hol),
      .discard_fenced  (discard_fenced),
      .discard_q       (discard_q),
      .discard_record  (discard_record),
      .words_left      (words_left),
      .out_valid       (out_valid),
      .out_sop         (out_sop),
      .out_free        (out_free),
      .out_cells       (out_cells),
      .sinking         (sinking),
      .header_load     (header_load),
      .load_hdr        (load_hdr),
      .load_q          (load_q),
      .sink_load       (sink_load),
      .entry_len       (entry_len),
      .entry_record    (entry_record),
      .entry_q         (entry_q),
      .slot_lost       (slot_lost),
      .slot_lost_q     (slot_lost_q),
      .slot_lost_record(slot_lost_record)
  );

  assign discard_start = rd_discard;

  // A read that is sent names no queue (NOQ), because its cells go back to the allocator with
  // its last word. The buffer names a discard's queue with each cell it counts free again.
  assign rd_q = rd_discard ? discard_q : oq_t'(NOQ);

  // WORD STREAM
  logic stream_free;
  oq_t cur_q;
  pkt_cells_t cur_cells;
  logic sink_end;
  oq_t sink_q;
  pkt_cells_t sink_cells;
  logic [RECORD_W-1:0] sink_record;
  logic cur_lost;
  oq_t lost_q;
  logic [RECORD_W-1:0] lost_record;
  logic end_lost;
  oq_t end_q;
  logic [RECORD_W-1:0] end_record;

  pc_outq_stream u_stream (
      .clk         (clk),
      .unit_rst    (unit_rst),
      .port_reset  (port_reset),
      .fault_flush (fault_flush),
      .flush_now   (flush_now),
      .header_load (header_load),
      .load_hdr    (load_hdr),
      .load_q      (load_q),
      .sink_load   (sink_load),
      .entry_len   (entry_len),
      .entry_record(entry_record),
      .entry_q     (entry_q),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_row      (rd_row),
      .rd_bad      (rd_bad),
      .rd_crc      (rd_crc),
      .pkt_valid   (pkt.valid),
      .pkt_ready   (pkt.ready),
      .pkt_data    (pkt.data),
      .pkt_sop     (pkt.sop),
      .pkt_cells   (pkt.cells),
      .pkt_eop     (pkt.eop),
      .pkt_bad     (pkt.bad),
      .pkt_crc     (pkt.crc),
      .out_valid   (out_valid),
      .out_sop     (out_sop),
      .out_cells   (out_cells),
      .out_free    (out_free),
      .words_left  (words_left),
      .sinking     (sinking),
      .stream_free (stream_free),
      .cur_q       (cur_q),
      .cur_cells   (cur_cells),
      .sink_end    (sink_end),
      .sink_q      (sink_q),
      .sink_cells  (sink_cells),
      .sink_record (sink_record),
      .cur_lost    (cur_lost),
      .lost_q      (lost_q),
      .lost_record (lost_record),
      .end_lost    (end_lost),
      .end_q       (end_q),
      .end_record  (end_record)
  );

  // FREED CELLS
  // verilator lint_off UNUSEDSIGNAL
  // The flush count is compared with the allocator's count by the bound checker only.
  cell_cnt_t [NOQ-1:0] flush;
  // verilator lint_on UNUSEDSIGNAL

  pc_outq_free u_free (
      .clk          (clk),
      .rst_n        (rst_n_q),
      .flush_now    (flush_now),
      .grant_valid  (room.grant_valid),
      .grant_q      (room.grant_q),
      .grant_cells  (room.grant_cells),
      .stream_free  (stream_free),
      .stream_q     (cur_q),
      .stream_cells (cur_cells),
      .sink_end     (sink_end),
      .sink_q       (sink_q),
      .sink_cells   (sink_cells),
      .release_valid(release_valid),
      .release_q    (release_q),
      .cancel_free  (cancel_valid),
      .cancel_q     (grant_head_q),
      .cancel_cells (grant_head_cells),
      .free_valid   (room.free_valid),
      .free_q       (room.free_q),
      .free_cells   (room.free_cells),
      .owed         (owed),
      .flush        (flush)
  );

  // DROP REPORTS
  logic report_valid;
  logic report_counted;
  logic report_hol;
  logic report_fenced;
  oq_t report_q;
  logic [RECORD_W-1:0] report_record;

  pc_outq_purge #(
      .NSLOT(NSLOT)
  ) u_purge (
      .clk           (clk),
      .rst_n         (rst_n_q),
      .flush_now     (flush_now),
      .fault_flush   (fault_flush),
      .port_reset    (port_reset),
      .absorb        (absorb),
      .absorb_header (header_beat),
      .absorb_counted(absorb_counted),
      .absorb_q      (grant_head_q),
      .absorb_record ({beat_hdr.route, beat_hdr.fseq}),
      .discard_start (discard_start),
      .discard_hol   (discard_hol),
      .discard_fenced(discard_fenced),
      .discard_q     (discard_q),
      .discard_record(discard_record),
      .sink_end      (sink_end),
      .sink_q        (sink_q),
      .sink_record   (sink_record),
      .cur_lost      (cur_lost),
      .cur_q         (lost_q),
      .cur_record    (lost_record),
      .end_lost      (end_lost),
      .end_q         (end_q),
      .end_record    (end_record),
      .slot_lost     (slot_lost),
      .slot_q        (slot_lost_q),
      .slot_record   (slot_lost_record),
      .record_left   (record_left),
      .head_record   (head_record),
      .purging       (purging),
      .purging_next  (purging_next),
      .purge_pop     (purge_pop),
      .purge_q       (purge_q),
      .drop_valid    (drop_valid),
      .drop_q        (drop_q),
      .report_valid  (report_valid),
      .report_counted(report_counted),
      .report_hol    (report_hol),
      .report_fenced (report_fenced),
      .report_q      (report_q),
      .report_record (report_record)
  );

  assign stat.out_drop = report_counted;
  assign obs.out_drop = report_valid;
  assign obs.out_drop_q = report_q;
  assign obs.out_drop_route = report_record[FSEQ_W+:ROUTE_W];
  assign obs.out_drop_fseq = report_record[FSEQ_W-1:0];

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
      .rst_n           (rst_n_q),
      .cbuf_err        (cbuf_err),
      .cam_repair_valid(cam_repair_valid),
      .cam_repair_index(cam_repair_index),
      .cam_lost_valid  (cam_lost_valid),
      .cam_lost_index  (cam_lost_index),
      .ovf_repair_valid(ovf_repair_valid),
      .ovf_repair_index(ovf_repair_index),
      .ovf_lost        (ovf_lost),
      .refused_valid   (overflow_refused),
      .refused_addr    (refused_addr),
      .flush_valid     (fault_flush),
      .ev              (err.ev)
  );

  // Discard events have a channel of their own and go out with their count, so none waits
  // behind another event of the port.
  always_comb begin
    drop_err.ev = '0;
    if (report_hol) drop_err.ev = error_event(UNIT_OUTQ, ERR_HOL_TIMEOUT, ERR_ADDR_W'(report_q));
    if (report_fenced) begin
      drop_err.ev = error_event(UNIT_OUTQ, ERR_FENCED_DROP, ERR_ADDR_W'(report_q));
    end
  end

endmodule
