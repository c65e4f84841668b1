// Payload row assembly for the packet committed last by the input queues.
module pc_inq_rx
  import pc_pkg::*;
(
    input logic clk,
    input logic flush,

    // COMMIT
    input logic  enq_valid,
    input iq_t   enq_q,
    input plen_t enq_len,

    // PAYLOAD
    input logic               data_valid,
    input logic [ WORD_W-1:0] data,
    input logic               end_valid,
    input logic               end_bad,
    input logic [CRC32_W-1:0] end_crc,

    // BUFFER
    output logic                 wr_valid,
    output logic [    ROW_W-1:0] wr_row,
    output logic                 wr_end,
    output logic                 wr_bad,
    output logic [  CRC32_W-1:0] wr_crc,
    output logic                 writing,    // a committed packet still has words to come
    output iq_t                  writing_q
);

  logic in_data_valid;
  logic [WORD_W-1:0] in_data;
  logic in_end_valid;
  logic in_end_bad;
  logic [CRC32_W-1:0] in_end_crc;
  logic take_word;
  logic last_word;
  plen_t packet_len;
  plen_t words_seen;
  logic low_held;
  logic [WORD_W-1:0] low_word;

  // WORD DELAY
  // The first payload word can arrive in the commit cycle, so every word is delayed by one
  // cycle and the buffer never sees a row in the cycle of its enqueue.
  always_ff @(posedge clk) begin
    if (flush) begin
      in_data_valid <= 1'b0;
      in_end_valid  <= 1'b0;
    end else begin
      in_data_valid <= data_valid;
      in_end_valid  <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= data;
    in_end_bad <= end_bad;
    in_end_crc <= end_crc;
  end

  // ROW ASSEMBLY
  assign take_word = writing && in_data_valid && (words_seen != packet_len);
  assign last_word = (words_seen + plen_t'(1)) == packet_len;
  assign wr_valid = take_word && (low_held || last_word);
  assign wr_row = low_held ? {in_data, low_word} : {{WORD_W{1'b0}}, in_data};

  always_ff @(posedge clk) begin
    if (flush) begin
      writing  <= 1'b0;
      low_held <= 1'b0;
    end else if (enq_valid) begin
      writing  <= 1'b1;
      low_held <= 1'b0;
    end else begin
      if (take_word) low_held <= !(low_held || last_word);
      if (writing && in_end_valid) writing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      writing_q  <= enq_q;
      packet_len <= enq_len;
      words_seen <= '0;
    end else if (take_word) begin
      words_seen <= words_seen + plen_t'(1);
    end
    if (take_word && !low_held) low_word <= in_data;
  end

  // TRAILER
  // A half row left by an aborted packet is dropped. The buffer pads the packet to its length
  // and the trailer is bad, so its contents never matter.
  assign wr_end = writing && in_end_valid;
  assign wr_bad = in_end_bad || (words_seen != packet_len);
  assign wr_crc = in_end_crc;

endmodule
