// Protocol and invariant checks for pc_outq.
module pc_outq_chk
  import pc_pkg::*;
#(
    localparam int GRANT_CNT_W  = 4,
    localparam int FLAG_CNT_W   = 7,
    localparam int NSLOT        = 2,            // start slots of pc_outq
    localparam int REPORT_DEPTH = 4,            // drop reports pc_outq_purge can hold
    localparam int ROOM_W       = REPLAY_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic port_reset,
    input logic flush_now,
    input logic fault_flush,
    input logic purging,
    input logic unit_rst,
    input logic buffer_fault,
    input logic lost_now,  // a valid CAM entry is lost
    input logic [15:0] hol_timeout,
    input logic [NOQ-1:0] hol_expired,
    input logic [2:0] report_need,  // drop reports waiting after this cycle
    input logic fenced,  // PORT_CTRL.FENCE itself
    input logic [NOQ-1:0] head_bad,
    input logic [NOQ-1:0] blocked,
    input logic sel_discard,
    input logic sel_hol,
    input logic sel_fenced,

    // CROSSBAR AND GRANTS
    input logic beat_valid,
    input logic beat_sop,
    input logic beat_eop,
    input logic beat_bad,
    input logic [ROW_WORDS-1:0] beat_wmask,
    input port_t beat_port,
    input oq_t beat_oq,
    input plen_t beat_len,
    input logic in_packet,
    input logic grant_valid,
    input logic grant_full,
    input logic grant_empty,
    input oq_t grant_head_q,
    input port_t grant_head_src,
    input pkt_cells_t grant_head_cells,
    input logic [GRANT_CNT_W-1:0] stale_count,
    input logic cancel_valid,
    input logic [GRANT_CNT_W-1:0] cancel_pending,

    // BUFFER
    input logic room_ready,
    input logic cbuf_ready,
    input logic enq_valid,
    input logic wr_valid,
    input logic [NOQ-1:0] head_valid,
    input header_t [NOQ-1:0] head_hdr,
    input logic [NOQ-1:0] head_seen,
    input cell_cnt_t [NOQ-1:0] queue_pkts,
    input logic [FLAG_CNT_W-1:0] flag_count[NOQ],
    input logic deq_valid,
    input oq_t deq_q,
    input logic rd_valid,
    input logic rd_ready,
    input logic rd_last,
    input plen_t words_left,
    input logic last_word,
    input logic words_zero,
    input logic [NSLOT-1:0] slot_waits,  // header still to load, not dropped
    input plen_t [NSLOT-1:0] slot_len,
    input logic [$clog2(NSLOT * MAX_PKT_CELLS + 1)-1:0] waiting_cells,
    input logic [ROOM_W-1:0] waiting_words,
    input logic reporting,
    input logic [$clog2(REPORT_DEPTH + 1)-1:0] reports_queued,

    // TRANSMITTER
    input logic pkt_valid,
    input logic pkt_ready,
    input logic [WORD_W-1:0] pkt_data,
    input logic pkt_sop,
    input logic pkt_eop,
    input logic pkt_bad,
    input pkt_cells_t pkt_cells,

    // ALLOCATOR
    input logic free_valid,
    input pkt_cells_t free_cells,
    input logic [NSAQ-1:0] cam_valid,
    input prefix_t [NSAQ-1:0] cam_entry,
    input logic [NSAQ-1:0] cam_lost,
    input logic [NOVF-1:0] ovf_valid,
    input logic [NOVF-1:0] ovf_lost,
    input prefix_t [NOVF-1:0] ovf_entry,
    input cell_cnt_t [NOQ-1:0] owed,
    input cell_cnt_t [NOQ-1:0] flush,
    input cell_cnt_t buffer_free,  // the buffer's free count
    input logic sink_free_late,  // a sink's free waits for the next cycle
    input logic stream_open,
    input logic sinking,
    input logic [NSLOT-1:0] slot_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  plen_t pkt_len;
  assign pkt_len = pkt_data[ROUTE_W+:PLEN_W];

  // GRANT ORDER
  a_grant_no_overflow :
  assert property (!(grant_valid && grant_full));
  a_sop_has_grant :
  assert property (beat_valid && beat_sop |-> !grant_empty);
  a_sop_queue_order :
  assert property (beat_valid && beat_sop && !grant_empty
      |-> beat_oq == grant_head_q && beat_port == grant_head_src);
  a_sop_cells :
  assert property (beat_valid && beat_sop && !beat_eop && !grant_empty |-> cells_of(
      beat_len
  ) == grant_head_cells);
  a_beat_framing :
  assert property (beat_valid && beat_sop |-> !in_packet);
  a_cancel_beat :
  assert property (beat_valid && beat_sop && beat_eop |-> beat_bad && beat_wmask == '0);
  a_cancel_counted :
  assert property (cancel_valid |-> cancel_pending != '0);
  a_beat_inside :
  assert property (beat_valid && !beat_sop |-> in_packet && beat_wmask != '0);
  a_stale_bound :
  assert property (stale_count <= GRANT_CNT_W'(XBAR_PEND * 2));

  // BUFFER
  // The port reset is tested in the sampled expression, not in disable iff, which sees the
  // reset as it changes at the clock edge.
  a_enq_ready :
  assert property (enq_valid |-> cbuf_ready && !port_reset);
  a_grant_ready :
  assert property (grant_valid |-> room_ready);
  a_grant_no_flush :
  assert property (grant_valid |-> !flush_now);
  a_room_ready :
  assert property (room_ready |-> cbuf_ready);
  a_beat_ready :
  assert property (beat_valid && beat_sop && !flush_now && stale_count == '0 |-> cbuf_ready);
  a_write_ready :
  assert property (wr_valid |-> cbuf_ready);
  a_deq_head :
  assert property (deq_valid |-> head_valid[deq_q] && !port_reset);
  for (genvar q = 0; q < NOQ; q++) begin : g_queue
    a_head_stable :
    assert property (!port_reset && head_valid[q] && head_seen[q] |-> head_hdr[q] == $past(
        head_hdr[q]
    ));
    a_flags_match :
    assert property (!port_reset && !purging && cbuf_ready
        |-> cell_cnt_t'(flag_count[q]) == queue_pkts[q]);
    a_flush_bound :
    assert property (flush[q] <= owed[q]);
  end
  a_last_row :
  assert property (!port_reset && rd_valid && rd_ready && words_left == plen_t'(1) |-> rd_last);
  a_last_row_early :
  assert property (!port_reset && rd_valid && rd_ready && rd_last |-> words_left == plen_t'(1));

  // REGISTERED FLAGS AND COUNTS
  cred_t slot_cells;
  logic [ROOM_W-1:0] slot_words;

  always_comb begin
    slot_cells = '0;
    slot_words = '0;
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_waits[s]) begin
        slot_cells = slot_cells + cred_t'(cells_of(slot_len[s]));
        slot_words = slot_words + ROOM_W'(slot_len[s]) + ROOM_W'(1);
      end
    end
  end

  a_last_word_flag :
  assert property (last_word == (words_left == plen_t'(1)));
  a_words_zero_flag :
  assert property (words_zero == (words_left == '0));
  a_waiting_cells :
  assert property (cred_t'(waiting_cells) == slot_cells);
  a_waiting_words :
  assert property (waiting_words == slot_words);
  a_reporting_flag :
  assert property (reporting == (reports_queued != '0));

  // WORD STREAM
  logic  open;
  plen_t remaining;

  always_ff @(posedge clk) begin
    if (!rst_n || port_reset) begin
      open <= 1'b0;
      remaining <= '0;
    end else if (pkt_valid && pkt_ready) begin
      if (pkt_sop) begin
        open <= 1'b1;
        remaining <= pkt_len;
      end else begin
        remaining <= remaining - plen_t'(1);
        if (pkt_eop) open <= 1'b0;
      end
    end
  end

  a_pkt_hold :
  assert property (rst_n && !port_reset && pkt_valid && !pkt_ready
      |=> port_reset || (pkt_valid && $stable(
      pkt_data
  ) && $stable(
      pkt_sop
  ) && $stable(
      pkt_eop
  )));
  a_sop_closed :
  assert property (!port_reset && pkt_valid && pkt_sop |-> !open && !pkt_eop);
  a_payload_open :
  assert property (!port_reset && pkt_valid && !pkt_sop |-> open);
  a_eop_count :
  assert property (!port_reset && pkt_valid && !pkt_sop |-> pkt_eop == (remaining == plen_t'(1)));
  a_bad_eop :
  assert property (pkt_valid && pkt_bad |-> pkt_eop);
  a_sop_cells_ok :
  assert property (pkt_valid && pkt_sop |-> pkt_cells == cells_of(pkt_len));
  // The room rule is asserted at START in pc_ltx_chk (a_room_cells, a_room_words). By the
  // header handshake the START has already charged the room, so it is not checked here.
  a_reset_quiet :
  assert property (port_reset |-> !pkt_valid);

  // FLUSH, LOST ENTRIES AND TIMEOUTS
  // Ready is one flop and the buffer fault, so it is compared with the terms it stands for
  logic lost_any;
  logic buffer_ready;

  always_ff @(posedge clk) begin
    lost_any <= !unit_rst && lost_now;
    buffer_ready <= !unit_rst && cbuf_ready;
  end

  a_ready_terms :
  assert property (room_ready == (buffer_ready && !port_reset && !buffer_fault && !fault_flush
      && !purging && !lost_any));
  a_refuse_flush :
  assert property (fault_flush || purging || lost_any |-> !room_ready);
  a_purge_no_enqueue :
  assert property (purging |-> !enq_valid);
  // Drops that meet in one cycle are queued, and none may find the queue full.
  a_report_room :
  assert property (report_need <= 3'(REPORT_DEPTH));
  a_timeout_off :
  assert property (hol_timeout == '0 |=> hol_expired == '0);

  // DISCARD REASONS
  // A discard leaves its queue in the cycle after its pick, with the reason of the pick cycle.
  // A known-bad head that is not fenced raises no event, whether or not it has timed out.
  logic fenced_last;
  logic [NOQ-1:0] expired_last;
  logic [NOQ-1:0] bad_last;

  always_ff @(posedge clk) begin
    fenced_last <= fenced;
    expired_last <= hol_expired;
    bad_last <= head_bad & ~blocked;
  end

  a_discard_has_reason :
  assert property (deq_valid && sel_discard
      |-> fenced_last || expired_last[deq_q] || bad_last[deq_q]);
  a_discard_fenced_reason :
  assert property (deq_valid && sel_discard |-> sel_fenced == fenced_last);
  a_discard_timeout_reason :
  assert property (deq_valid && sel_discard |-> sel_hol == (!fenced_last && !bad_last[deq_q]));
  // The fence applies in the cycles in which the register holds it, with no lag, so no packet
  // leaves its queue to be sent in one of them.
  a_fenced_no_send :
  assert property (deq_valid && !sel_discard |-> !fenced);

  // ALLOCATOR
  a_free_cells :
  assert property (free_valid |-> free_cells != '0 && free_cells <= pkt_cells_t'(MAX_PKT_CELLS));
  for (genvar k = 0; k < NSAQ; k++) begin : g_entry
    for (genvar j = 0; j < NSAQ; j++) begin : g_other
      if (j != k) begin : g_pair
        a_cam_unique :
        assert property (cam_valid[k] && cam_valid[j] |-> cam_entry[k] != cam_entry[j]);
      end
    end
  end

  // An XOFF that finds its prefix in the overflow table and takes a CAM entry frees the
  // overflow entry in the same cycle, so no prefix is held in both.
  for (genvar k = 0; k < NSAQ; k++) begin : g_cam_entry
    for (genvar i = 0; i < NOVF; i++) begin : g_ovf_entry
      a_ovf_apart :
      assert property (cam_valid[k] && !cam_lost[k] && ovf_valid[i] && !ovf_lost[i]
          |-> cam_entry[k] != ovf_entry[i]);
    end
  end

  // ALLOWANCE AGAINST THE BUFFER
  // The allowances add up to the whole buffer, so a cell must be in the buffer's free count by
  // the time its allowance goes back, or a commit could find too few free cells. A flush
  // empties the free count and the rebuild refills it, with the output not ready meanwhile.
  int   owed_total;
  logic output_empty;

  always_comb begin
    owed_total = 0;
    for (int q = 0; q < NOQ; q++) owed_total = owed_total + int'(owed[q]);
  end

  a_allowance_behind_buffer :
  assert property (cbuf_ready && !flush_now |-> owed_total + int'(buffer_free) >= OUT_CELLS);

  // With nothing in the output and no free on its way, only the flush count may still be owed,
  // and it goes back in the cycles that follow. The allocator keeps its headroom as the
  // allowance less the same count and any withdrawn grant on its way back (a_counts_match of
  // its proof), so once the flush count is out the headroom is full again.
  assign output_empty = cbuf_ready && !flush_now && !purging
      && buffer_free == cell_cnt_t'(OUT_CELLS) && grant_empty && slot_valid == '0
      && !stream_open && !sinking && !sink_free_late && !free_valid;

  a_empty_owes_flush :
  assert property (output_empty |-> owed == flush);

endmodule

bind pc_outq pc_outq_chk u_pc_outq_chk (
    .clk             (clk),
    .rst_n           (rst_n_q),
    .port_reset      (port_reset),
    .flush_now       (flush_now),
    .fault_flush     (fault_flush),
    .purging         (purging),
    .unit_rst        (unit_rst),
    .buffer_fault    (buffer_fault),
    .lost_now        ((cam_valid & cam_lost) != '0),
    .hol_timeout     (cfg.hol_timeout),
    .hol_expired     (hol_expired),
    .report_need     (u_purge.report_need),
    .fenced          (cfg.port_fence[PORT]),
    .head_bad        (head_bad),
    .blocked         (blocked),
    .sel_discard     (u_dequeue.sel_discard),
    .sel_hol         (u_dequeue.sel_hol),
    .sel_fenced      (u_dequeue.sel_fenced),
    .beat_valid      (beat.valid),
    .beat_sop        (beat.sop),
    .beat_eop        (beat.eop),
    .beat_bad        (beat.bad),
    .beat_wmask      (beat.wmask),
    .beat_port       (beat.port),
    .beat_oq         (beat.oq),
    .beat_len        (beat_hdr.len),
    .in_packet       (u_store.in_packet),
    .grant_valid     (room.grant_valid),
    .grant_full      (u_store.grant_full),
    .grant_empty     (u_store.grant_empty),
    .grant_head_q    (grant_head_q),
    .grant_head_src  (u_store.grant_head_src),
    .grant_head_cells(grant_head_cells),
    .stale_count     (u_store.stale_count),
    .cancel_valid    (cancel_valid),
    .cancel_pending  (u_store.queue_pending[grant_head_q]),
    .room_ready      (room.ready),
    .cbuf_ready      (cbuf_ready),
    .enq_valid       (u_store.enq_valid),
    .wr_valid        (u_store.wr_valid),
    .head_valid      (head_valid),
    .head_hdr        (head_hdr),
    .head_seen       (head_seen),
    .queue_pkts      (u_store.queue_pkts),
    .flag_count      (u_store.flag_count),
    .deq_valid       (deq_valid),
    .deq_q           (deq_q),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_last         (u_store.rd_last),
    .words_left      (words_left),
    .last_word       (u_stream.last_word_q),
    .words_zero      (u_stream.words_zero_q),
    .slot_waits      (u_dequeue.u_slots.slot_waiting & ~u_dequeue.u_slots.slot_gone),
    .slot_len        ({u_dequeue.u_slots.slot[1].hdr.len, u_dequeue.u_slots.slot[0].hdr.len}),
    .waiting_cells   (u_dequeue.u_slots.waiting_cells),
    .waiting_words   (u_dequeue.u_slots.waiting_words),
    .reporting       (u_purge.reporting),
    .reports_queued  (u_purge.queued),
    .pkt_valid       (pkt.valid),
    .pkt_ready       (pkt.ready),
    .pkt_data        (pkt.data),
    .pkt_sop         (pkt.sop),
    .pkt_eop         (pkt.eop),
    .pkt_bad         (pkt.bad),
    .pkt_cells       (pkt.cells),
    .free_valid      (room.free_valid),
    .free_cells      (room.free_cells),
    .cam_valid       (room.cam_valid),
    .cam_entry       (room.cam_entry),
    .cam_lost        (cam_lost),
    .ovf_valid       (ovf_valid),
    .ovf_lost        (ovf_lost),
    .ovf_entry       (ovf_entry),
    .owed            (owed),
    .flush           (flush),
    .buffer_free     (u_store.buffer_free_cells),
    .sink_free_late  (u_free.sink_free),
    .stream_open     (u_stream.cur_open),
    .sinking         (sinking),
    .slot_valid      (u_dequeue.u_slots.slot_valid)
);
