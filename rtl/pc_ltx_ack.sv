// Packet tables and received ACK and NAK of the link transmitter.
module pc_ltx_ack
  import pc_pkg::*;
#(
    parameter  int PTR_W  = REPLAY_W + 1,
    localparam int SLOT_W = REPLAY_W - 1   // a packet takes two words at least
) (
    input logic clk,
    input logic srst,
    input logic seq_restart,

    // FIRST TRANSMISSION
    input logic tx_end,  // END or END_NULL goes next
    input logic end_good,
    input lseq_t next_seq,
    input lseq_t acked_seq,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [CRC32_W-1:0] pkt_crc,

    // CONTROL WORDS RECEIVED
    input logic cw_valid,
    input cw_type_e cw_type,
    input logic [CW_BODY_W-1:0] cw_body,

    // ACK AND NAK
    output logic ack_valid_q,
    output logic ack_busy_q,
    output lseq_t ack_seq_q,
    output logic ack_apply,
    output logic [PTR_W-1:0] ack_ptr,  // end of the packets that the ACK retires
    output logic unacked,  // next_seq differs from acked_seq
    output logic ack_at_next,  // ack_seq_q equals next_seq
    output logic progress,
    output logic nak_apply,

    // REPLAY
    input logic crc_lookup,
    input logic [SLOT_W-1:0] replay_slot,  // slot of the replayed packet
    output logic [CRC32_W-1:0] rp_crc
);

  localparam int SLOTS = 2 ** SLOT_W;

  // PACKET TABLES
  // Each sent packet leaves its end pointer, for retiring on a cumulative
  // ACK, and its CRC-32, for the END of a replay.
  //
  // The END decision settles late and would reach every row enable of both tables, so the
  // entry is registered and written a cycle after END. An ACK lookup of the slot in that
  // cycle takes the registered pointer instead of the table.
  logic table_write;
  logic [SLOT_W-1:0] table_slot;
  logic [PTR_W-1:0] table_end_ptr;
  logic [CRC32_W-1:0] table_crc;
  logic ack_lookup;
  logic ack_meets_end;
  logic ack_meets_write;
  logic [SLOT_W-1:0] ack_slot;
  logic [PTR_W-1:0] end_ptr_read;

  always_ff @(posedge clk) begin
    if (srst) table_write <= 1'b0;
    else table_write <= end_good;
  end

  // Loaded in every END cycle, sent or not, so that END itself only reaches the write enable
  always_ff @(posedge clk) begin
    if (tx_end) begin
      table_slot <= next_seq[SLOT_W-1:0];
      table_end_ptr <= wr_ptr;
      table_crc <= pkt_crc;
    end
  end

  pc_ram_2p #(
      .DEPTH(SLOTS),
      .WIDTH(PTR_W)
  ) u_end_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(table_slot),
      .wr_data(table_end_ptr),
      .rd_en  (ack_lookup),
      .rd_addr(ack_slot),
      .rd_data(end_ptr_read)
  );

  pc_ram_2p #(
      .DEPTH(SLOTS),
      .WIDTH(CRC32_W)
  ) u_crc_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(table_slot),
      .wr_data(table_crc),
      .rd_en  (crc_lookup),
      .rd_addr(replay_slot),
      .rd_data(rp_crc)
  );

  // RECEIVED ACK AND NAK
  // The table is read in the cycle the word arrives and the pointers move in
  // the next one. A lookup that meets the END of a packet on its slot cannot
  // belong to a valid ACK and is skipped.
  logic ack_in;
  lseq_t ack_in_seq;
  logic ack_nak_q;
  logic ack_read_q;
  logic ack_in_range;  // ack_seq_q lies between acked_seq and next_seq
  logic ack_at_base;  // ack_seq_q equals acked_seq
  logic ack_in_window;
  logic ack_bypass_q;
  logic [PTR_W-1:0] bypass_ptr_q;
  lseq_t acked_kept;  // acked_seq_next unless the sequences restart
  lseq_t ack_offset;
  lseq_t ack_window;

  assign ack_in = cw_valid && (cw_type inside {CW_ACK, CW_NAK});
  assign ack_in_seq = cw_body[BODY_SEQ_LSB+:LSEQ_W];
  assign ack_slot = SLOT_W'(ack_in_seq - LSEQ_W'(1));
  assign ack_meets_end = end_good && next_seq[SLOT_W-1:0] == ack_slot;
  assign ack_meets_write = table_write && table_slot == ack_slot;
  assign ack_lookup = ack_in && !ack_meets_end && !ack_meets_write;

  always_ff @(posedge clk) begin
    if (srst || seq_restart) ack_valid_q <= 1'b0;
    else ack_valid_q <= ack_in;
  end

  always_ff @(posedge clk) begin
    ack_nak_q <= (cw_type == CW_NAK);
    ack_busy_q <= cw_body[BODY_BUSY_BIT];
    ack_read_q <= ack_in && !ack_meets_end;
    ack_seq_q <= ack_in_seq;
    ack_bypass_q <= ack_meets_write;
    bypass_ptr_q <= table_end_ptr;
  end

  // The sequence compares are made a cycle ahead on the next values of the three sequences,
  // so the replay decision and the START behind it begin at flops. Both outcomes of END are
  // compared, and END and the restart only select.
  assign acked_kept = ack_apply ? ack_seq_q : acked_seq;
  assign ack_offset = ack_in_seq - acked_kept;
  assign ack_window = next_seq - acked_kept;

  always_ff @(posedge clk) begin
    if (srst || seq_restart) begin
      unacked <= 1'b0;
      ack_in_range <= ack_in_seq == '0;
      ack_at_base <= ack_in_seq == '0;
      ack_at_next <= ack_in_seq == '0;
    end else begin
      unacked <= end_good ? ack_window != '1 : ack_window != '0;
      ack_in_range <= end_good ? ack_offset <= ack_window + LSEQ_W'(1) : ack_offset <= ack_window;
      ack_at_base <= ack_in_seq == acked_kept;
      ack_at_next <= end_good ? ack_in_seq == next_seq + LSEQ_W'(1) : ack_in_seq == next_seq;
    end
  end

  assign ack_in_window = ack_valid_q && ack_in_range;
  assign progress = ack_in_window && !ack_at_base && ack_read_q;
  assign ack_apply = progress;
  assign ack_ptr = ack_bypass_q ? bypass_ptr_q : end_ptr_read;
  assign nak_apply = ack_in_window && ack_nak_q && (ack_at_base || ack_read_q);

endmodule
