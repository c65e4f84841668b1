// The purge unit behind the registered port reset and buffer fault flush of the output queue.
module pc_outq_purge_flush
  import pc_pkg::*;
#(
    parameter  int NSLOT    = 2,
    localparam int RECORD_W = ROUTE_W + FSEQ_W
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst,  // soft reset flag of the register block
    input logic buffer_fault,
    input logic absorb,
    input logic absorb_header,
    input logic absorb_counted,
    input oq_t absorb_q,
    input logic [RECORD_W-1:0] absorb_record,
    input logic discard_start,
    input logic discard_hol,
    input logic discard_fenced,
    input oq_t discard_q,
    input logic [RECORD_W-1:0] discard_record,
    input logic sink_end,
    input oq_t sink_q,
    input logic [RECORD_W-1:0] sink_record,
    input logic cur_lost,
    input oq_t cur_q,
    input logic [RECORD_W-1:0] cur_record,
    input logic end_lost,
    input oq_t end_q,
    input logic [RECORD_W-1:0] end_record,
    input logic [NSLOT-1:0] slot_lost,
    input oq_t [NSLOT-1:0] slot_q,
    input logic [NSLOT-1:0][RECORD_W-1:0] slot_record,
    input logic [NOQ-1:0] record_left,
    input logic [NOQ-1:0][RECORD_W-1:0] head_record,
    output logic purging,
    output logic purging_next,
    output logic purge_pop,
    output oq_t purge_q,
    output logic drop_valid,
    output oq_t drop_q,
    output logic report_valid,
    output logic report_counted,
    output logic report_hol,
    output logic report_fenced,
    output oq_t report_q,
    output logic [RECORD_W-1:0] report_record
);

  logic port_reset;
  logic fault_flush;
  logic flush_now;

  // FLUSH SOURCES
  // Both are registered and cleared by the chip reset, as in the output queue.
  always_ff @(posedge clk) begin
    if (!rst_n) port_reset <= 1'b0;
    else port_reset <= port_rst;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || port_reset) fault_flush <= 1'b0;
    else fault_flush <= buffer_fault;
  end

  assign flush_now = port_reset || fault_flush;

  pc_outq_purge #(
      .NSLOT(NSLOT)
  ) u_purge (
      .clk(clk),
      .rst_n(rst_n),
      .flush_now(flush_now),
      .fault_flush(fault_flush),
      .port_reset(port_reset),
      .absorb(absorb),
      .absorb_header(absorb_header),
      .absorb_counted(absorb_counted),
      .absorb_q(absorb_q),
      .absorb_record(absorb_record),
      .discard_start(discard_start),
      .discard_hol(discard_hol),
      .discard_fenced(discard_fenced),
      .discard_q(discard_q),
      .discard_record(discard_record),
      .sink_end(sink_end),
      .sink_q(sink_q),
      .sink_record(sink_record),
      .cur_lost(cur_lost),
      .cur_q(cur_q),
      .cur_record(cur_record),
      .end_lost(end_lost),
      .end_q(end_q),
      .end_record(end_record),
      .slot_lost(slot_lost),
      .slot_q(slot_q),
      .slot_record(slot_record),
      .record_left(record_left),
      .head_record(head_record),
      .purging(purging),
      .purging_next(purging_next),
      .purge_pop(purge_pop),
      .purge_q(purge_q),
      .drop_valid(drop_valid),
      .drop_q(drop_q),
      .report_valid(report_valid),
      .report_counted(report_counted),
      .report_hol(report_hol),
      .report_fenced(report_fenced),
      .report_q(report_q),
      .report_record(report_record)
  );

endmodule
