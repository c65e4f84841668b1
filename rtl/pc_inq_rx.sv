// Header commit and payload row assembly for the input queues.
module pc_inq_rx
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // HEADER
    input  logic      hdr_valid,
    input  header_t   hdr,
    input  iq_t       lookup_q,
    input  cell_cnt_t room_cells,      // cells the chosen queue may still take
    input  logic      fenced,
    input  logic      busy,            // refuse for an isolation queue bound or a CAM fault
    output logic      hdr_resp_valid,
    output logic      hdr_accept,
    output logic      hdr_busy,
    output logic      credit_error,

    // PAYLOAD
    input logic               data_valid,
    input logic [ WORD_W-1:0] data,
    input logic               end_valid,
    input logic               end_bad,
    input logic [CRC32_W-1:0] end_crc,

    // BUFFER
    output logic                     enq_valid,
    output iq_t                      enq_q,
    output header_t                  enq_hdr,
    output pkt_cells_t               enq_cells,
    output logic                     wr_valid,
    output logic       [  ROW_W-1:0] wr_row,
    output logic                     wr_end,
    output logic                     wr_bad,
    output logic       [CRC32_W-1:0] wr_crc,
    output logic                     writing,    // a committed packet still has words to come
    output iq_t                      writing_q
);

  logic fits;
  logic take_word;
  logic last_word;
  plen_t packet_len;
  plen_t words_seen;
  logic low_held;
  logic [WORD_W-1:0] low_word;

  // COMMIT
  assign enq_cells = cells_of(hdr.len);
  assign fits = room_cells >= cell_cnt_t'(enq_cells);
  assign enq_valid = hdr_valid && !flush && !fenced && !busy && fits;
  assign enq_q = lookup_q;
  assign enq_hdr = hdr;
  assign credit_error = hdr_valid && !flush && !fenced && !busy && !fits;

  // The response must follow every header, reset or not, so only rst_n clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_resp_valid <= 1'b0;
      hdr_accept <= 1'b0;
      hdr_busy <= 1'b0;
    end else begin
      hdr_resp_valid <= hdr_valid;
      hdr_accept <= enq_valid;
      hdr_busy <= hdr_valid && !flush && !fenced && busy;
    end
  end

  // ROW ASSEMBLY
  assign take_word = writing && data_valid && (words_seen != packet_len);
  assign last_word = (words_seen + plen_t'(1)) == packet_len;
  assign wr_valid = take_word && (low_held || last_word);
  assign wr_row = low_held ? {data, low_word} : {{WORD_W{1'b0}}, data};

  always_ff @(posedge clk) begin
    if (flush) begin
      writing  <= 1'b0;
      low_held <= 1'b0;
    end else if (enq_valid) begin
      writing  <= 1'b1;
      low_held <= 1'b0;
    end else begin
      if (take_word) low_held <= !(low_held || last_word);
      if (writing && end_valid) writing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      writing_q  <= enq_q;
      packet_len <= hdr.len;
      words_seen <= '0;
    end else if (take_word) begin
      words_seen <= words_seen + plen_t'(1);
    end
    if (take_word && !low_held) low_word <= data;
  end

  // TRAILER
  // A half row left by an aborted packet is dropped. The buffer pads the packet to its length
  // and the trailer is bad, so its contents never matter.
  assign wr_end = writing && end_valid;
  assign wr_bad = end_bad || (words_seen != packet_len);
  assign wr_crc = end_crc;

endmodule
