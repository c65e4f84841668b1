// Skid buffers of the link transmitter for flow-control words and packet words.
module pc_ltx_skid
  import pc_pkg::*;
(
    input logic clk,
    input logic srst,

    // FLOW-CONTROL WORDS
    input logic cw_req,
    input cw_type_e cw_type,
    input logic [CW_BODY_W-1:0] cw_body,
    output logic cw_ready,
    input logic cw_pop,
    output logic cw_head_valid,
    output cw_type_e cw_head_type,
    output logic [CW_BODY_W-1:0] cw_head_body,

    // PACKET WORDS
    input logic pkt_valid,
    input logic [WORD_W-1:0] pkt_data,
    input logic pkt_sop,
    input pkt_cells_t pkt_cells,
    input logic pkt_eop,
    input logic pkt_bad,
    input logic [CRC32_W-1:0] pkt_crc,
    output logic sk_ready,
    output logic sk_push,
    input logic sk_pop,
    output logic sk_valid,
    output logic [WORD_W-1:0] sk_data,
    output logic sk_eop,
    output logic sk_bad,
    output logic [CRC32_W-1:0] sk_crc,
    output logic head_sop,
    output pkt_cells_t head_cells
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_CW = $clog2(SKID_DEPTH + 1);
  localparam int SKID_W = WORD_W + 2 + CRC32_W;
  localparam int CW_W = CW_TYPE_W + CW_BODY_W;

  // FLOW-CONTROL WORD SKID
  // Flow control hands its words over on a registered ready, and the word it hands over keeps
  // the value of that cycle. It goes out from here after NAK and ACK.
  logic cw_push;
  logic cw_empty;
  logic [SKID_CW-1:0] cw_count;
  logic [SKID_CW-1:0] cw_count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cw_full;  // the registered ready keeps pushes off a full skid
  /* verilator lint_on UNUSEDSIGNAL */

  assign cw_push = cw_req && cw_ready;
  assign cw_head_valid = !cw_empty;

  pc_fifo #(
      .WIDTH(CW_W),
      .DEPTH(SKID_DEPTH)
  ) u_cw_skid (
      .clk      (clk),
      .rst_n    (!srst),
      .clear    (1'b0),
      .push     (cw_push),
      .push_data({cw_type, cw_body}),
      .full     (cw_full),
      .pop      (cw_pop),
      .pop_data ({cw_head_type, cw_head_body}),
      .empty    (cw_empty),
      .count    (cw_count)
  );

  assign cw_count_next = cw_count + SKID_CW'(cw_push) - SKID_CW'(cw_pop);

  always_ff @(posedge clk) begin
    if (srst) cw_ready <= 1'b0;
    else cw_ready <= cw_count_next < SKID_CW'(SKID_DEPTH);
  end

  // PACKET WORD SKID
  // Words from the output queues land here against a registered ready, so the output never
  // sees a take that depends on its own valid in the same cycle.
  logic sk_empty;
  logic [SKID_CW-1:0] sk_count;
  logic [SKID_CW-1:0] sk_count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sk_full;  // the registered ready keeps pushes off a full skid
  /* verilator lint_on UNUSEDSIGNAL */

  assign sk_push  = pkt_valid && sk_ready;
  assign sk_valid = !sk_empty;

  pc_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (!srst),
      .clear    (1'b0),
      .push     (sk_push),
      .push_data({pkt_data, pkt_eop, pkt_bad, pkt_crc}),
      .full     (sk_full),
      .pop      (sk_pop),
      .pop_data ({sk_data, sk_eop, sk_bad, sk_crc}),
      .empty    (sk_empty),
      .count    (sk_count)
  );

  assign sk_count_next = sk_count + SKID_CW'(sk_push) - SKID_CW'(sk_pop);

  // The header flag and cells of the head are kept in flops of their own beside the skid,
  // because the skid's read pointer selects every bit of the word and reaches them late.
  logic behind_sop;  // the word behind the head
  pkt_cells_t behind_cells;

  always_ff @(posedge clk) begin
    if (sk_pop && sk_count == SKID_CW'(2)) begin
      head_sop   <= behind_sop;
      head_cells <= behind_cells;
    end else if (sk_push && (sk_count == '0 || (sk_pop && sk_count == SKID_CW'(1)))) begin
      head_sop   <= pkt_sop;
      head_cells <= pkt_cells;
    end
    if (sk_push && sk_count_next == SKID_CW'(2)) begin
      behind_sop   <= pkt_sop;
      behind_cells <= pkt_cells;
    end
  end

  always_ff @(posedge clk) begin
    if (srst) sk_ready <= 1'b0;
    else sk_ready <= sk_count_next < SKID_CW'(SKID_DEPTH);
  end

endmodule
