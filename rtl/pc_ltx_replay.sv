// Replay decision, retrain request and replay sequencer of the link transmitter.
module pc_ltx_replay
  import pc_pkg::*;
  import pc_crc_pkg::*;
#(
    parameter int PTR_W = REPLAY_W + 1,
    parameter int TIMER_W = 16,
    localparam int ATTEMPT_W = 4
) (
    input logic clk,
    input logic srst,
    input logic on_line,
    input logic start_open,
    input logic slot_free,
    input logic seq_restart,
    input logic resume,
    input logic charge_valid,
    input cred_t tx_room,
    input logic [TIMER_W-1:0] timeout_cycles,
    input logic [ATTEMPT_W-1:0] retrain_limit,
    input logic tx_idle,
    input lseq_t next_seq,
    input lseq_t acked_seq,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] retire_ptr,
    input logic unacked,
    input logic ack_valid_q,
    input logic ack_busy_q,
    input logic ack_at_next,
    input logic progress,
    input logic nak_apply,
    input logic rb_rd_ready,
    input logic rb_head_valid,
    input plen_t rb_head_len,
    input logic rb_head_dbe,
    output logic replay_due,
    output logic replay_due_live,  // replay_due on a live link
    output logic ack_timeout,
    output logic retrain_req,
    output logic rb_broken,
    output logic rp_pending,
    output logic rp_start,
    output logic rp_idle,
    output logic rp_charging,
    output logic rp_waiting,  // replayed header seen, waiting for its START
    output logic rp_slot,
    output logic rp_send_start,
    output logic rp_start_ready,  // rp_send_start in a free slot on a live link
    output logic rp_send_end,
    output pkt_cells_t rp_cells,
    output plen_t rp_len,
    output lseq_t rp_seq,
    output logic [CRC16_W-1:0] rp_seq_check,  // check share of rp_seq in a START body
    output logic rb_rd_valid,
    output logic [REPLAY_W-1:0] rb_rd_addr,
    output logic rb_pop,
    output logic rb_pop_ready,  // rb_pop in a free slot
    output logic rp_end_ready  // rp_send_end in a free slot
);

  localparam int CHECKED_W = CW_TYPE_W + CW_BODY_W;

  function automatic logic [CRC16_W-1:0] seq_check(input lseq_t seq);
    return crc16_data_part(CHECKED_W'(seq) << BODY_SEQ_LSB);
  endfunction

  typedef enum logic [2:0] {
    RP_OFF,
    RP_CHARGE,
    RP_START,
    RP_HDR,
    RP_PAY,
    RP_END
  } rp_state_e;

  rp_state_e rp_state;

  // REPLAY CONTROL
  logic [TIMER_W-1:0] ack_timer;
  logic [TIMER_W-1:0] ack_timer_step;
  logic timer_clear;
  logic timer_reached;  // ack_timer is at or past the timeout
  logic ack_timeout_live;
  logic [ATTEMPT_W-1:0] attempts;
  logic resume_due;
  logic rp_resumed;  // the pending replay is the one of a resume
  logic rp_counted;  // a replay starts that counts towards the retrain limit
  logic rp_abort;
  logic rp_last;
  logic rb_dbe_stop;
  logic rp_busy_only;  // every reason for the pending replay is a busy NAK
  logic other_due;

  // The timer also runs during a replay, which can wait for credits that never come.
  // Its compare with the timeout is registered with the timer, so a new timeout value is
  // used from the cycle after it is written.
  assign ack_timeout_live = !rp_pending && !rb_broken && unacked && timer_reached;
  assign ack_timeout = on_line && ack_timeout_live;
  assign timer_clear = progress || !on_line || rp_start || rp_pending || !unacked || ack_timeout;
  assign ack_timer_step = ack_timer + TIMER_W'(1);

  // A packet cut off by the link drop is still being taken at a resume. It is replayed with
  // the others once it has ended, so the resume asks for a replay while it is in progress.
  assign resume_due = resume && (unacked || !tx_idle);
  assign replay_due = (nak_apply && (!ack_at_next || !tx_idle)) || ack_timeout || resume_due;
  assign replay_due_live = (nak_apply && (!ack_at_next || !tx_idle)) ||
      ack_timeout_live || resume_due;
  assign other_due = ack_timeout || resume_due || (nak_apply && !ack_busy_q);
  assign rp_start = (rp_state == RP_OFF) && rp_pending && on_line && tx_idle &&
      unacked && !ack_valid_q && !rb_broken;
  assign rp_counted = rp_start && !rp_busy_only && !rp_resumed;

  always_ff @(posedge clk) begin
    if (srst || seq_restart) begin
      rp_pending <= 1'b0;
      ack_timer <= '0;
      timer_reached <= timeout_cycles == '0;
      attempts <= '0;
      retrain_req <= 1'b0;
      rp_busy_only <= 1'b0;
      rp_resumed <= 1'b0;
    end else begin
      // A replay cut off by the link drop is left to the resume, which asks for a new one in
      // the first cycle up. Kept pending, it would start in that cycle and the resume would
      // start a second.
      if (!on_line) rp_pending <= 1'b0;
      else if (replay_due || (rp_abort && unacked)) rp_pending <= 1'b1;
      else if (rp_start || (rp_state == RP_OFF && tx_idle && !unacked)) rp_pending <= 1'b0;

      if (!on_line) rp_resumed <= 1'b0;
      else if (resume_due) rp_resumed <= 1'b1;
      else if (rp_start || !rp_pending) rp_resumed <= 1'b0;

      if (timer_clear) begin
        ack_timer <= '0;
        timer_reached <= timeout_cycles == '0;
      end else begin
        ack_timer <= ack_timer_step;
        timer_reached <= ack_timer_step >= timeout_cycles;
      end

      // Replays asked for only by busy NAKs wait for the isolation queue to drain and do not
      // count towards a retrain.
      if (other_due) rp_busy_only <= 1'b0;
      else if (replay_due) rp_busy_only <= !rp_pending || rp_busy_only;

      // The replay of a resume carries on the replays before the link drop and is not
      // counted, so a retrain always gets a replay on the line.
      if (progress || !on_line) attempts <= '0;
      else if (rp_counted && attempts != '1) attempts <= attempts + ATTEMPT_W'(1);

      if (!on_line) retrain_req <= 1'b0;
      else if (rb_dbe_stop) retrain_req <= 1'b1;
      else if (rp_counted && retrain_limit != '0 && attempts + ATTEMPT_W'(1) >= retrain_limit)
        retrain_req <= 1'b1;
    end
  end

  // A double error stops the replay when the word reaches the head, so the packets ahead of
  // it still go out. The link is retrained and must then restart its sequences, because the
  // packet cannot be sent again.
  always_ff @(posedge clk) begin
    if (srst || !on_line) rb_broken <= 1'b0;
    else if (rb_dbe_stop) rb_broken <= 1'b1;
  end

  // REPLAY SEQUENCER
  plen_t rp_left;
  plen_t rp_hdr_len;
  logic rp_hdr_bad;
  lseq_t rp_seq_next;
  logic [PTR_W-1:0] rp_issue_ptr;
  logic rp_seen;  // the replayed header has been at the head for a cycle, its fields are below

  assign rb_dbe_stop = rb_head_valid && rb_head_dbe && (rp_state inside {RP_START, RP_HDR, RP_PAY});
  assign rp_slot = on_line && slot_free;
  assign rb_rd_valid = (rp_state != RP_OFF) && (rp_issue_ptr != wr_ptr) && rb_rd_ready;
  assign rb_rd_addr = rp_issue_ptr[REPLAY_W-1:0];

  // REPLAYED HEADER
  // The fields of a replayed header are registered in its first cycle at the head, so that the
  // START decision starts from flops and not from the replay read. The head cannot move while
  // the replay waits in RP_START.
  always_ff @(posedge clk) begin
    if (srst || rp_state != RP_START || rp_send_start || rp_pending) rp_seen <= 1'b0;
    else if (rb_head_valid) rp_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rp_seen) begin
      rp_hdr_len <= rb_head_len;
      rp_cells   <= cells_of(rb_head_len);
      rp_hdr_bad <= rb_head_len == '0 || rb_head_len > PLEN_W'(MAX_PLEN);
    end
  end

  // A header that cannot be trusted ends the replay, and the ACK timeout retries it
  assign rp_abort = (rp_state != RP_OFF) && (!on_line || rb_dbe_stop ||
      (rp_state == RP_START && rp_slot && rp_seen && rp_hdr_bad));
  // A head with a double error has stopped the replay by the time rp_seen is set
  assign rp_start_ready = (rp_state == RP_START) && rp_seen && !rp_hdr_bad && !rp_pending &&
      !charge_valid && (cred_t'(rp_cells) <= tx_room);
  assign rp_send_start = rp_start_ready && rp_slot && start_open;
  assign rp_end_ready = rp_state == RP_END;
  assign rp_send_end = rp_end_ready && rp_slot;
  assign rp_last = (rp_seq + LSEQ_W'(1) == next_seq);
  assign rb_pop_ready = rb_head_valid && !rb_head_dbe && (rp_state inside {RP_HDR, RP_PAY});
  assign rb_pop = rp_slot && rb_pop_ready;

  always_ff @(posedge clk) begin
    if (srst || seq_restart || rp_abort) begin
      rp_state <= RP_OFF;
    end else begin
      unique case (rp_state)
        RP_OFF: if (rp_start) rp_state <= RP_CHARGE;
        RP_CHARGE: if (rp_slot) rp_state <= RP_START;
        RP_START:
        if (rp_pending) rp_state <= RP_OFF;
        else if (rp_send_start) rp_state <= RP_HDR;
        RP_HDR: if (rb_pop) rp_state <= RP_PAY;
        RP_PAY: if (rb_pop && rp_left == PLEN_W'(1)) rp_state <= RP_END;
        RP_END: if (rp_send_end) rp_state <= (rp_last || rp_pending) ? RP_OFF : RP_START;
        default: rp_state <= RP_OFF;
      endcase
    end
  end

  assign rp_idle = rp_state == RP_OFF;
  assign rp_charging = rp_state == RP_CHARGE;
  assign rp_waiting = rp_state == RP_START && rp_seen;

  always_comb begin
    rp_seq_next = rp_seq;
    if (rp_start) rp_seq_next = acked_seq;
    else if (rp_send_end) rp_seq_next = rp_seq + LSEQ_W'(1);
  end

  always_ff @(posedge clk) begin
    rp_seq <= rp_seq_next;
    if (rp_start) rp_seq_check <= seq_check(acked_seq);
    else if (rp_send_end) rp_seq_check <= seq_check(rp_seq + LSEQ_W'(1));
    if (rp_start) rp_issue_ptr <= retire_ptr;
    else if (rb_rd_valid) rp_issue_ptr <= rp_issue_ptr + PTR_W'(1);
    if (rp_send_start) begin
      rp_left <= rp_hdr_len;
      rp_len  <= rp_hdr_len;
    end else if (rb_pop && rp_state == RP_PAY) rp_left <= rp_left - PLEN_W'(1);
  end

endmodule
