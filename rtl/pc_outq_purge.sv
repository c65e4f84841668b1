// Drop reports of one output port, and the purge of every packet lost in a flush.
module pc_outq_purge
  import pc_pkg::*;
#(
    parameter  int NSLOT        = 2,
    localparam int RECORD_W     = ROUTE_W + FSEQ_W,         // route, then flow sequence
    localparam int REPORT_DEPTH = 4,
    localparam int QUEUED_W     = $clog2(REPORT_DEPTH + 1)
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
    input logic discard_fenced,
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
    output logic report_valid,  // one report per cycle, from flops
    output logic report_counted,
    output logic report_hol,
    output logic report_fenced,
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
  logic [QUEUED_W-1:0] queued;  // reports waiting, the first one shown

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
  assign purge_take = purging && !absorb && !flush_start && (queued == '0);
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
  // An arrival taken and thrown away, a discard and the end of a sunk packet can meet in one
  // cycle. Each is queued and reported in a cycle of its own, and the purge waits while any
  // report waits. A queue head leaves at most every second cycle, so the queue drains.
  localparam int SOURCES = 4;  // absorb, discard, sink, purge
  localparam int NEED_W = $clog2(REPORT_DEPTH + SOURCES);

  typedef struct packed {
    logic counted;
    logic hol;
    logic fenced;
    oq_t q;
    logic [RECORD_W-1:0] record;
  } report_t;

  report_t [REPORT_DEPTH-1:0] queue;  // entry 0 is reported
  logic [SOURCES-1:0] new_valid;
  report_t [SOURCES-1:0] new_report;
  report_t purge_report;
  report_t [REPORT_DEPTH-1:0] queue_next;
  logic [NEED_W-1:0] report_need;  // entries after this cycle, never past REPORT_DEPTH

  always_comb begin
    purge_report = '{
        counted: purge_fault,
        hol: 1'b0,
        fenced: 1'b0,
        q: purge_q,
        record: purge_record
    };
    if (lost_cur) begin
      purge_report.q = lost_cur_q;
      purge_report.record = lost_cur_record;
    end else if (lost_end) begin
      purge_report.q = lost_end_q;
      purge_report.record = lost_end_record;
    end else if (lost_slot != '0) begin
      purge_report.q = lost_slot_q[lost_pick];
      purge_report.record = lost_slot_record[lost_pick];
    end
  end

  always_comb begin
    new_valid[0] = absorb && absorb_header;
    new_report[0] = '{
        counted: absorb_counted,
        hol: 1'b0,
        fenced: 1'b0,
        q: absorb_q,
        record: absorb_record
    };
    new_valid[1] = discard_start;
    new_report[1] = '{
        counted: 1'b1,
        hol: discard_hol,
        fenced: discard_fenced,
        q: discard_q,
        record: discard_record
    };
    new_valid[2] = sink_end;
    new_report[2] = '{counted: 1'b1, hol: 1'b1, fenced: 1'b0, q: sink_q, record: sink_record};
    new_valid[3] = purge_take && purge_any;
    new_report[3] = purge_report;
  end

  // Shift out the reported entry and append the new ones in source order.
  always_comb begin
    for (int i = 0; i < REPORT_DEPTH - 1; i++) queue_next[i] = queue[i+1];
    queue_next[REPORT_DEPTH-1] = queue[REPORT_DEPTH-1];
    report_need = (queued == '0) ? '0 : NEED_W'(queued) - NEED_W'(1);
    for (int n = 0; n < SOURCES; n++) begin
      if (new_valid[n]) begin
        for (int i = 0; i < REPORT_DEPTH; i++) begin
          if (report_need == NEED_W'(i)) queue_next[i] = new_report[n];
        end
        report_need = report_need + NEED_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= (report_need > NEED_W'(REPORT_DEPTH)) ? QUEUED_W'(REPORT_DEPTH)
          : QUEUED_W'(report_need);
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  // The reports leave the unit on drop_err and obs, timed from an ideal clock edge against a
  // late clock tree, so the report flag has a flop of its own instead of a compare on queued.
  logic reporting;  // queued is not zero

  always_ff @(posedge clk) begin
    if (!rst_n) reporting <= 1'b0;
    else reporting <= report_need != '0;
  end

  assign report_valid = reporting;
  assign report_counted = report_valid && queue[0].counted;
  assign report_hol = report_valid && queue[0].hol;
  assign report_fenced = report_valid && queue[0].fenced;
  assign report_q = queue[0].q;
  assign report_record = queue[0].record;

endmodule
