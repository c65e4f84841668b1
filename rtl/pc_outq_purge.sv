// Drop reports of one output port, and the purge of every packet lost in a flush.
module pc_outq_purge
  import pc_pkg::*;
#(
    parameter  int NSLOT    = 2,
    localparam int RECORD_W = ROUTE_W + FSEQ_W  // route, then flow sequence
) (
    input logic clk,
    input logic rst_n,
    input logic flush_now,
    input logic fault_flush,
    input logic port_reset,

    // PACKETS DROPPED ON ARRIVAL
    input logic absorb,  // stale grant arrived, header or cancel beat
    input logic absorb_header,
    input logic absorb_counted,  // after a buffer fault, not a port reset
    input oq_t absorb_q,
    input logic [RECORD_W-1:0] absorb_record,

    // DISCARDS
    input logic discard_start,
    input logic discard_hol,
    input oq_t discard_q,
    input logic [RECORD_W-1:0] discard_record,
    input logic sink_end,
    input oq_t sink_q,
    input logic [RECORD_W-1:0] sink_record,

    // PACKETS LOST IN A FLUSH
    input logic cur_lost,
    input oq_t cur_q,
    input logic [RECORD_W-1:0] cur_record,
    input logic end_lost,  // ended just before a port reset, in the transmitter's reset
    input oq_t end_q,
    input logic [RECORD_W-1:0] end_record,
    input logic [NSLOT-1:0] slot_lost,
    input oq_t [NSLOT-1:0] slot_q,
    input logic [NSLOT-1:0][RECORD_W-1:0] slot_record,
    input logic [NOQ-1:0] record_left,  // queue records not yet purged
    input logic [NOQ-1:0][RECORD_W-1:0] head_record,
    output logic purging,
    output logic purging_next,  // out of reset
    output logic purge_pop,
    output oq_t purge_q,

    // RESULTS
    output logic drop_valid,  // a purged or absorbed packet leaves its queue's count
    output oq_t drop_q,
    output logic hol_valid,
    output oq_t hol_q,
    output logic report_valid,  // registered
    output logic report_counted,
    output oq_t report_q,
    output logic [RECORD_W-1:0] report_record
);

  // LOST PACKETS
  // The packet being sent, one that ended just before a port reset and those in the start
  // slots are taken at the first cycle of the flush, because the flush clears them. The queue
  // records outlive it.
  logic lost_cur;
  oq_t lost_cur_q;
  logic [RECORD_W-1:0] lost_cur_record;
  logic lost_end;
  oq_t lost_end_q;
  logic [RECORD_W-1:0] lost_end_record;
  logic [NSLOT-1:0] lost_slot;
  oq_t [NSLOT-1:0] lost_slot_q;
  logic [NSLOT-1:0][RECORD_W-1:0] lost_slot_record;
  logic lost_pick;
  logic purge_fault;  // the flush came from a buffer fault and is counted
  logic flush_seen;
  logic flush_start;
  logic purge_any;
  logic purge_take;
  logic [RECORD_W-1:0] purge_record;

  // The record is chosen with the queue rather than indexed by it, because the queue number
  // has room for more queues than there are.
  always_comb begin
    purge_q = '0;
    purge_record = '0;
    for (int q = NOQ - 1; q >= 0; q--) begin
      if (record_left[q]) begin
        purge_q = oq_t'(q);
        purge_record = head_record[q];
      end
    end
  end

  assign flush_start = flush_now && !flush_seen;
  assign lost_pick = !lost_slot[0];
  assign purge_any = lost_cur || lost_end || (lost_slot != '0) || (record_left != '0);
  assign purge_take = purging && !absorb && !flush_start;
  assign purging_next = flush_now || (purging && purge_any);
  assign purge_pop   = purge_take && !lost_cur && !lost_end && (lost_slot == '0)
      && (record_left != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen <= 1'b0;
      purging <= 1'b0;
      purge_fault <= 1'b0;
    end else begin
      flush_seen <= flush_now;
      purging <= purging_next;
      if (port_reset) purge_fault <= 1'b0;
      else if (fault_flush) purge_fault <= 1'b1;
      else if (!purging) purge_fault <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_cur  <= 1'b0;
      lost_end  <= 1'b0;
      lost_slot <= '0;
    end else begin
      if (purge_take && lost_cur) lost_cur <= 1'b0;
      else if (purge_take && lost_end) lost_end <= 1'b0;
      else if (purge_take && (lost_slot != '0)) lost_slot[lost_pick] <= 1'b0;
      if (flush_start && cur_lost) lost_cur <= 1'b1;
      if (flush_start && end_lost) lost_end <= 1'b1;
      for (int s = 0; s < NSLOT; s++) begin
        if (flush_start && slot_lost[s]) lost_slot[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_start && cur_lost) begin
      lost_cur_q <= cur_q;
      lost_cur_record <= cur_record;
    end
    if (flush_start && end_lost) begin
      lost_end_q <= end_q;
      lost_end_record <= end_record;
    end
    for (int s = 0; s < NSLOT; s++) begin
      if (flush_start && slot_lost[s]) begin
        lost_slot_q[s] <= slot_q[s];
        lost_slot_record[s] <= slot_record[s];
      end
    end
  end

  assign drop_valid = absorb_counted || (purge_pop && purge_fault);
  assign drop_q = absorb_counted ? absorb_q : purge_q;

  // REPORTS
  // An arrival cannot wait, so it takes the report of its cycle and the purge waits.
  logic next_valid;
  logic next_counted;
  oq_t next_q;
  logic [RECORD_W-1:0] next_record;

  always_comb begin
    next_valid = 1'b1;
    next_counted = 1'b1;
    next_q = discard_q;
    next_record = discard_record;
    if (absorb) begin
      next_valid = absorb_header;
      next_counted = absorb_counted;
      next_q = absorb_q;
      next_record = absorb_record;
    end else if (discard_start) begin
      next_q = discard_q;
    end else if (sink_end) begin
      next_q = sink_q;
      next_record = sink_record;
    end else if (purge_take && lost_cur) begin
      next_counted = purge_fault;
      next_q = lost_cur_q;
      next_record = lost_cur_record;
    end else if (purge_take && lost_end) begin
      next_counted = purge_fault;
      next_q = lost_end_q;
      next_record = lost_end_record;
    end else if (purge_take && (lost_slot != '0)) begin
      next_counted = purge_fault;
      next_q = lost_slot_q[lost_pick];
      next_record = lost_slot_record[lost_pick];
    end else if (purge_pop) begin
      next_counted = purge_fault;
      next_q = purge_q;
      next_record = purge_record;
    end else begin
      next_valid = 1'b0;
    end
  end

  assign hol_valid = (discard_start && discard_hol) || sink_end;
  assign hol_q = discard_start ? discard_q : sink_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid   <= 1'b0;
      report_counted <= 1'b0;
    end else begin
      report_valid   <= next_valid;
      report_counted <= next_valid && next_counted;
    end
  end

  always_ff @(posedge clk) begin
    report_q <= next_q;
    report_record <= next_record;
  end

endmodule
