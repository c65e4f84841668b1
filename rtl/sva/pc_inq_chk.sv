// Commit, grant order, crossbar beat and isolation entry checks for pc_inq.
module pc_inq_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic port_rst,
    input logic [NPORT-1:0] fence_before,
    input logic own_fence_before,
    input port_t [NIQ-1:0] queue_out,
    input logic [NIQ-1:0] head_fenced,
    input logic hdr_valid,
    input plen_t hdr_len,
    input logic hdr_resp_valid,
    input logic hdr_accept,
    input logic enq_valid,
    input iq_t enq_q,
    input logic wr_valid,
    input logic writing,
    input logic deq_valid,
    input iq_t deq_q,
    input cell_cnt_t [NIQ-1:0] q_pkts,
    input logic [NIQ-1:0] head_valid,
    input logic [NIQ-1:0] head_eligible,
    input logic [NIQ-1:0] head_busy,
    input header_t [NIQ-1:0] head_hdr,
    input logic grant_valid,
    input iq_t grant_q,
    input logic grant_discard,
    input logic discard_deq,
    input logic discard_timeout,
    input logic discard_fenced,
    input err_event_t drop_ev,
    input logic [NIQ-1:0] head_expired,
    input logic in_drop,
    input logic walk_counted,  // a flushed packet counted in this cycle
    input logic buf_flush,
    input logic [2:0] drop_count,
    input logic [NSAQ-1:0] lookup_hold,
    input logic stage_valid,
    input logic [NSAQ-1:0] saq_lost,
    input logic xfer_done,
    input logic beat_valid,
    input logic beat_ready,
    input logic [ROW_W-1:0] beat_data,
    input logic [ROW_WORDS-1:0] beat_wmask,
    input logic beat_sop,
    input logic beat_eop,
    input logic beat_bad,
    input port_t beat_port,
    input logic buf_ready,
    input logic side_busy,
    input cell_cnt_t free_cells,
    input logic release_valid,
    input iq_t release_q,
    input cell_cnt_t reserved_cells,
    input cell_cnt_t avail_cells,
    input logic hdr_busy,
    input logic [NSAQ-1:0] saq_valid,
    input prefix_t [NSAQ-1:0] saq_prefix,
    input cell_cnt_t [NSAQ-1:0] saq_cells,
    input cell_cnt_t [NIQ-1:0] q_cells,
    input cell_cnt_t [NSAQ-1:0] granted_cells,
    input cell_cnt_t [NSAQ-1:0] reserve_left,
    input logic [NIQ-1:0] head_bad,
    input logic [NSAQ-1:0] saq_empty,
    input logic [NSAQ-1:0] saq_blocked,
    input logic [NSAQ-1:0] saq_xoff,
    input logic saq_set_valid,
    input logic [SAQ_W-1:0] saq_set_index,
    input prefix_t saq_set_prefix,
    input logic saq_free_valid,
    input logic [SAQ_W-1:0] saq_free_index,
    input logic xoff_req,
    input logic xoff_ack,
    input logic xfer_running,
    input logic xfer_close_pending,
    input logic xfer_head_null,
    input logic [$bits(header_t)/BEAT_SELECT_W:0] send_header,
    input logic [ROW_W/BEAT_SELECT_W:0] send_row
);

  localparam int ORDER_DEPTH = XFER_PEND + 1;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int COUNT_W = 8;

  logic flush;
  logic handshake;
  logic sop_handshake;
  logic payload_handshake;
  cell_cnt_t enq_q_pkts;
  header_t order_hdr[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_write;
  logic [ORDER_W-1:0] order_read;
  logic [ORDER_W:0] order_count;
  logic [COUNT_W-1:0] outstanding;  // grants not yet reported done
  logic in_packet;
  logic cut;
  logic [PLEN_W-1:0] rows_left;
  header_t beat_hdr;

  function automatic logic [ORDER_W-1:0] next_slot(input logic [ORDER_W-1:0] slot);
    return (slot == ORDER_W'(ORDER_DEPTH - 1)) ? '0 : slot + ORDER_W'(1);
  endfunction

  assign flush = !rst_n || soft_rst;
  assign handshake = beat_valid && beat_ready;
  logic [NIQ-1:0] eligible_before;

  always_ff @(posedge clk) begin
    if (flush) eligible_before <= '0;
    else eligible_before <= head_eligible;
  end
  assign sop_handshake = handshake && beat_sop;
  assign payload_handshake = handshake && !beat_sop;
  assign enq_q_pkts = q_pkts[enq_q];
  assign beat_hdr = header_t'(beat_data[WORD_W-1:0]);

  // GRANT ORDER MODEL
  always_ff @(posedge clk) begin
    if (flush) begin
      order_write <= '0;
      order_read  <= '0;
      order_count <= '0;
    end else begin
      if (grant_valid && !grant_discard) begin
        order_hdr[order_write] <= head_hdr[grant_q];
        order_write <= next_slot(order_write);
      end
      if (sop_handshake) order_read <= next_slot(order_read);
      order_count <= order_count + (ORDER_W + 1)'(grant_valid && !grant_discard)
          - (ORDER_W + 1)'(sop_handshake);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(grant_valid && !grant_discard) - COUNT_W'(xfer_done);
    end
  end

  // Packets granted before a buffer flush end early with a bad eop.
  logic [ORDER_W:0] null_left;

  always_ff @(posedge clk) begin
    if (flush) begin
      null_left <= '0;
    end else if (buf_flush) begin
      null_left <= order_count + (ORDER_W + 1)'(in_packet);
    end else if (payload_handshake && beat_eop && null_left != '0) begin
      null_left <= null_left - (ORDER_W + 1)'(1);
    end
  end

  // A packet cut by a port reset stays open in this model until its closing beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      cut <= 1'b0;
    end else if (sop_handshake) begin
      in_packet <= 1'b1;
      rows_left <= (beat_hdr.len + PLEN_W'(1)) >> 1;
    end else if (payload_handshake) begin
      in_packet <= !beat_eop;
      rows_left <= rows_left - PLEN_W'(1);
      if (beat_eop) cut <= 1'b0;
    end else if (soft_rst && in_packet) begin
      cut <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // HEADER COMMIT
  a_resp_follows_header :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> hdr_resp_valid == $past(
      hdr_valid
  ));
  a_accept_with_resp :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_accept |-> hdr_resp_valid);
  a_commit_counts :
  assert property (@(posedge clk) disable iff (flush) !flush && enq_valid
      && !(deq_valid && deq_q == enq_q) |=> soft_rst || q_pkts[$past(
      enq_q
  )] == $past(
      enq_q_pkts
  ) + cell_cnt_t'(1));
  a_one_packet_in_progress :
  assert property (@(posedge clk) disable iff (flush) enq_valid |-> !writing);
  a_header_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |=> !hdr_valid);
  a_commit_from_stage :
  assert property (@(posedge clk) disable iff (flush) enq_valid |-> stage_valid);
  a_lost_refuses :
  assert property (@(posedge clk) disable iff (flush) $past(
      rst_n
  ) && (saq_valid & $past(
      saq_valid & saq_lost
  )) != '0 |-> !enq_valid);
  a_write_in_packet :
  assert property (@(posedge clk) disable iff (flush) wr_valid |-> writing);
  a_own_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst == port_rst);
  for (genvar q = 0; q < NIQ; q++) begin : g_fence
    a_head_fence :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_fenced[q] == (fence_before[queue_out[q]] || own_fence_before));
  end
  a_nothing_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |-> !enq_valid && !deq_valid);

  // GRANTS
  a_grant_on_head :
  assert property (@(posedge clk) disable iff (flush) grant_valid |-> head_valid[grant_q]);
  a_drop_after_release :
  assert property (@(posedge clk) disable iff (flush) discard_deq && !grant_valid
      |-> !head_busy[deq_q] && !head_eligible[deq_q] && !eligible_before[deq_q]);
  a_drop_room :
  assert property (@(posedge clk) disable iff (flush) discard_deq || (grant_valid && grant_discard)
      |-> drop_count < 3'(XFER_PEND));

  // DISCARD EVENTS
  logic drop_timeout;
  logic drop_fenced;

  assign drop_timeout = discard_deq && discard_timeout;
  assign drop_fenced  = (discard_deq && discard_fenced) || (grant_valid && grant_discard);

  a_one_discard :
  assert property (@(posedge clk) disable iff (flush) !(discard_deq && grant_valid));
  a_timeout_event :
  assert property (@(posedge clk) disable iff (flush) drop_timeout
      |=> drop_ev == error_event(UNIT_INQ, ERR_HOL_TIMEOUT, ERR_ADDR_W'($past(deq_q))));
  a_fenced_event :
  assert property (@(posedge clk) disable iff (flush) drop_fenced && !drop_timeout
      |=> drop_ev == error_event(UNIT_INQ, ERR_FENCED_DROP, ERR_ADDR_W'($past(deq_q))));
  a_drop_event_cause :
  assert property (@(posedge clk) disable iff (flush) !drop_timeout && !drop_fenced
      |=> !drop_ev.valid);

  // DISCARD REASONS
  // A head is dropped for the reason it had in the cycle before the drop, and every counted
  // drop but a flushed packet or a known-bad head raises its event.
  logic [NIQ-1:0] fenced_last;
  logic [NIQ-1:0] expired_last;
  logic [NIQ-1:0] bad_last;
  logic bad_drop_last;
  logic walk_last;

  always_ff @(posedge clk) begin
    fenced_last <= head_fenced;
    expired_last <= head_expired;
    bad_last <= head_bad;
    bad_drop_last <= discard_deq && !fenced_last[deq_q] && !expired_last[deq_q];
    walk_last <= walk_counted;
  end

  a_discard_has_reason :
  assert property (@(posedge clk) disable iff (flush) discard_deq
      |-> fenced_last[deq_q] || expired_last[deq_q] || bad_last[deq_q]);
  a_discard_fenced_reason :
  assert property (@(posedge clk) disable iff (flush) discard_deq
      |-> discard_fenced == fenced_last[deq_q]);
  a_discard_timeout_reason :
  assert property (@(posedge clk) disable iff (flush) discard_deq
      |-> discard_timeout == (expired_last[deq_q] && !fenced_last[deq_q]));
  a_counted_drop_event :
  assert property (@(posedge clk) disable iff (flush) in_drop && !walk_last && !bad_drop_last
      |-> drop_ev.valid);

  a_flush_without_requests :
  assert property (@(posedge clk) disable iff (flush) buf_flush
      |-> head_busy == '0 && !grant_valid);
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COUNT_W'(XFER_PEND));
  a_done_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_done
      |-> outstanding != '0 || (grant_valid && !grant_discard));
  a_order_bound :
  assert property (@(posedge clk) disable iff (flush) order_count <= (ORDER_W + 1)'(XFER_PEND));

  // BEATS
  a_grant_order :
  assert property (@(posedge clk) disable iff (flush) sop_handshake
      |-> order_count != '0 && beat_hdr == order_hdr[order_read]);
  a_sop_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n) sop_handshake |-> !in_packet && !soft_rst);
  a_payload_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) payload_handshake |-> in_packet);
  a_eop_on_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) payload_handshake && !cut && !soft_rst
      && null_left == '0 |-> beat_eop == (rows_left == PLEN_W'(1)));
  a_close_form :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && (cut || soft_rst)
      |-> beat_eop && beat_bad && !beat_sop && in_packet);
  a_header_form :
  assert property (@(posedge clk) disable iff (flush) beat_valid && beat_sop
      |-> beat_wmask == '0 && !beat_eop);
  a_payload_form :
  assert property (@(posedge clk) disable iff (flush) beat_valid && !beat_sop |-> beat_wmask != '0);
  a_beat_held :
  assert property (@(posedge clk) disable iff (flush) !flush && beat_valid && !beat_ready
      && !buf_flush |=> soft_rst || (beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_sop
  ) && $stable(
      beat_eop
  ) && $stable(
      beat_port
  )));
  // ISOLATION ENTRIES
  logic set_duplicate;

  always_comb begin
    set_duplicate = 1'b0;
    for (int k = 0; k < NSAQ; k++) begin
      if (saq_valid[k] && saq_prefix[k] == saq_set_prefix) set_duplicate = 1'b1;
    end
  end

  a_busy_is_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_busy |-> hdr_resp_valid && !hdr_accept);
  a_saq_bound :
  assert property (@(posedge clk) disable iff (flush)
      saq_cells[0] <= cell_cnt_t'(SAQ_BOUND_CELLS) && saq_cells[1] <= cell_cnt_t'(SAQ_BOUND_CELLS)
      && saq_cells[2] <= cell_cnt_t'(SAQ_BOUND_CELLS) && saq_cells[3] <= cell_cnt_t'(SAQ_BOUND_CELLS));
  a_set_free_slot :
  assert property (@(posedge clk) disable iff (flush) saq_set_valid |-> !saq_valid[saq_set_index]);
  a_set_unique :
  assert property (@(posedge clk) disable iff (flush) saq_set_valid |-> !set_duplicate);
  a_free_idle_slot :
  assert property (@(posedge clk) disable iff (flush) saq_free_valid
      |-> saq_valid[saq_free_index] && saq_empty[saq_free_index] && !saq_blocked[saq_free_index]
      && !saq_xoff[saq_free_index]);
  a_free_unmatched :
  assert property (@(posedge clk) disable iff (flush) saq_free_valid
      |-> !lookup_hold[saq_free_index]);
  a_commit_keeps_entry :
  assert property (@(posedge clk) disable iff (flush) enq_valid && enq_q >= iq_t'(IQ_SAQ_BASE)
      |-> saq_valid[enq_q[SAQ_W-1:0]]
      && !(saq_free_valid && saq_free_index == enq_q[SAQ_W-1:0]));
  a_free_entry_empty :
  assert property (@(posedge clk) disable iff (flush) (~saq_valid & ~saq_empty) == '0);

  // UPSTREAM XOFF AND XON
  a_xoff_req_held :
  assert property (@(posedge clk) disable iff (flush) xoff_req && !xoff_ack |=> xoff_req);

  // CELLS
  logic [NSAQ-1:0] saq_count_match;
  logic [NSAQ-1:0] reserve_match;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      saq_count_match[k] = saq_cells[k] == q_cells[NDQ+k] + granted_cells[k];
      reserve_match[k] = reserve_left[k] == ((saq_valid[k]
          && saq_cells[k] < cell_cnt_t'(SAQ_BOUND_CELLS)) ?
          cell_cnt_t'(SAQ_BOUND_CELLS) - saq_cells[k] : '0);
    end
  end

  a_saq_count :
  assert property (@(posedge clk) disable iff (flush || buf_flush) saq_count_match == '1);
  a_reserve :
  assert property (@(posedge clk) disable iff (flush || buf_flush) reserve_match == '1);
  a_bad_head_held :
  assert property (@(posedge clk) disable iff (flush) (head_bad & head_eligible) == '0);

  // ROOM
  // Cells leave a queue's count only as the buffer returns them, one a cycle, so the count of
  // every queue that is dequeued and not yet returned must cover each return.
  cell_cnt_t [NIQ-1:0] out_cells;

  always_ff @(posedge clk) begin
    if (flush || buf_flush) begin
      out_cells <= '0;
    end else begin
      for (int q = 0; q < NIQ; q++) begin
        out_cells[q] <= out_cells[q] +
            ((deq_valid && deq_q == iq_t'(q)) ? cell_cnt_t'(cells_of(head_hdr[q].len)) : '0) -
            cell_cnt_t'(release_valid && release_q == iq_t'(q));
      end
    end
  end

  logic [NSAQ-1:0] granted_match;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) granted_match[k] = granted_cells[k] == out_cells[NDQ+k];
  end

  a_release_owed :
  assert property (@(posedge clk) disable iff (flush || buf_flush)
      release_valid |-> out_cells[release_q] != '0);
  a_granted_cells :
  assert property (@(posedge clk) disable iff (flush || buf_flush) granted_match == '1);

  // The room and every reserve are held in the buffer's free count.
  a_room_held :
  assert property (@(posedge clk) disable iff (flush)
      buf_ready |-> int'(avail_cells) + int'(reserved_cells) <= int'(free_cells));

  // Credit rule: the room falls only by the cells of a header and by a new reserve, which
  // flow control has counted or kept out of its promise, so the cells promised upstream
  // always fit.
  int header_cells;

  assign header_cells = hdr_valid ? int'(cells_of(hdr_len)) : 0;

  a_room_spent_only :
  assert property (@(posedge clk) disable iff (flush) !flush && buf_ready && !side_busy
      |=> int'(avail_cells) >= int'($past(avail_cells)) - $past(header_cells)
      - ($past(saq_set_valid) ? SAQ_BOUND_CELLS : 0));

  // BEAT SELECT COPIES
  a_send_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_header == {$bits(send_header){!xfer_running && !xfer_close_pending}});
  a_send_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_row == {$bits(send_row){xfer_running && !xfer_close_pending && !xfer_head_null
      && !soft_rst}});

endmodule

bind pc_inq pc_inq_chk u_pc_inq_chk (
    .clk           (clk),
    .rst_n         (rst_n_q),
    .soft_rst      (soft_rst),
    .port_rst      (cfg.port_rst[PORT]),
    .fence_before  (fence_before),
    .own_fence_before(fence_before[PORT]),
    .queue_out     (u_dequeue.queue_out),
    .head_fenced   (u_dequeue.head_fenced),
    .hdr_valid     (pkt.hdr_valid),
    .hdr_len       (pkt.hdr.len),
    .hdr_resp_valid(pkt.hdr_resp_valid),
    .hdr_accept    (pkt.hdr_accept),
    .enq_valid     (enq_valid),
    .enq_q         (enq_q),
    .wr_valid      (wr_valid),
    .writing       (writing),
    .deq_valid     (deq_valid),
    .deq_q         (deq_q),
    .q_pkts        (q_pkts),
    .head_valid    (req.head_valid),
    .head_eligible (req.head_eligible),
    .head_busy     (req.head_busy),
    .head_hdr      (buf_head_hdr),
    .grant_valid   (req.grant_valid),
    .grant_q       (req.grant_q),
    .grant_discard (req.grant_discard),
    .discard_deq   (discard_deq),
    .discard_timeout(discard_timeout),
    .discard_fenced(discard_fenced),
    .drop_ev       (drop_err.ev),
    .head_expired  (u_dequeue.u_head.expired),
    .in_drop       (stat.in_drop),
    .walk_counted  (walk_valid && u_dequeue.drop_counted),
    .buf_flush     (buf_flush),
    .drop_count    (u_xfer.drop_count),
    .lookup_hold   (lookup_hold),
    .stage_valid   (stage_valid),
    .saq_lost      (saq_lost),
    .xfer_done     (req.xfer_done),
    .beat_valid    (beat.valid),
    .beat_ready    (beat.ready),
    .beat_data     (beat.data),
    .beat_wmask    (beat.wmask),
    .beat_sop      (beat.sop),
    .beat_eop      (beat.eop),
    .beat_bad      (beat.bad),
    .beat_port     (beat.port),
    .buf_ready     (buf_ready),
    .side_busy     (side_busy),
    .free_cells    (free_cells),
    .release_valid (release_valid),
    .release_q     (release_q),
    .reserved_cells(reserved_cells),
    .avail_cells   (avail_cells),
    .hdr_busy      (pkt.hdr_busy),
    .saq_valid     (saq_valid),
    .saq_prefix    (saq_prefix),
    .saq_cells     (saq_cells),
    .q_cells       (q_cells),
    .granted_cells (u_room.granted_cells),
    .reserve_left  (u_room.reserve_left),
    .head_bad      (u_dequeue.head_bad),
    .saq_empty     (saq_empty),
    .saq_blocked   (saq_blocked),
    .saq_xoff      (saq_xoff),
    .saq_set_valid (saq_set_valid),
    .saq_set_index (saq_set_index),
    .saq_set_prefix(saq_set_prefix),
    .saq_free_valid(saq_free_valid),
    .saq_free_index(saq_free_index),
    .xoff_req      (bufstat.xoff_req),
    .xoff_ack      (bufstat.xoff_ack),
    .xfer_running  (u_xfer.running),
    .xfer_close_pending(u_xfer.close_pending),
    .xfer_head_null(u_xfer.head_null),
    .send_header   (u_xfer.send_header),
    .send_row      (u_xfer.send_row)
);
