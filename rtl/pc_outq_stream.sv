// Word stream of one output port to its link transmitter.
module pc_outq_stream
  import pc_pkg::*;
#(
    localparam int RECORD_W = ROUTE_W + FSEQ_W  // route, then flow sequence
) (
    input logic clk,
    input logic unit_rst,
    input logic port_reset,
    input logic fault_flush,
    input logic flush_now,

    // HEADER LOAD
    input logic header_load,
    input header_t load_hdr,
    input oq_t load_q,
    input logic sink_load,  // rows of a timed-out packet are read and thrown away
    input plen_t entry_len,
    input logic [RECORD_W-1:0] entry_record,
    input oq_t entry_q,

    // ROWS FROM THE BUFFER
    input logic rd_valid,
    output logic rd_ready,
    input logic [ROW_W-1:0] rd_row,
    input logic rd_bad,
    input logic [CRC32_W-1:0] rd_crc,

    // TRANSMITTER
    output logic pkt_valid,
    input logic pkt_ready,
    output logic [WORD_W-1:0] pkt_data,
    output logic pkt_sop,
    output pkt_cells_t pkt_cells,
    output logic pkt_eop,
    output logic pkt_bad,
    output logic [CRC32_W-1:0] pkt_crc,

    // STREAM STATE
    output logic out_valid,
    output logic out_sop,
    output pkt_cells_t out_cells,
    output logic out_free,
    output plen_t words_left,  // payload words still to load into the output register
    output logic sinking,

    // PACKETS THAT LEAVE
    output logic stream_free,
    output oq_t cur_q,
    output pkt_cells_t cur_cells,
    output logic sink_end,
    output oq_t sink_q,
    output pkt_cells_t sink_cells,
    output logic [RECORD_W-1:0] sink_record,
    output logic cur_lost,  // the packet in the stream is lost in a flush
    output oq_t lost_q,
    output logic [RECORD_W-1:0] lost_record,
    output logic end_lost,  // its last word went to a transmitter already in reset
    output oq_t end_q,
    output logic [RECORD_W-1:0] end_record
);

  // WORD STREAM
  // After a buffer fault the packet being sent is completed with zero words and ends bad.
  logic word_index;
  logic row_done;
  logic payload_load;
  logic sink_word;
  logic padding;
  logic out_eop;
  logic [WORD_W-1:0] out_data;
  logic out_bad;
  logic [CRC32_W-1:0] out_crc;
  logic [RECORD_W-1:0] cur_record;
  logic cur_open;  // header loaded, last word not yet taken
  logic word_taken;
  logic last_word_q;  // words_left is one
  logic words_zero_q;  // words_left is zero

  assign out_free = !out_valid || pkt_ready;
  assign row_done = word_index || last_word_q;
  assign payload_load = !words_zero_q && !sinking && (rd_valid || padding) && out_free
      && !flush_now;
  assign sink_word = sinking && !words_zero_q && rd_valid && !flush_now;
  assign sink_end = sink_word && last_word_q;
  // A row offered in the flush cycle is taken and thrown away, so that no handshake is left
  // open across the flush.
  assign rd_ready = (((payload_load && !padding) || sink_word) && row_done)
      || (flush_now && rd_valid);

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= '0;
      last_word_q <= 1'b0;
      words_zero_q <= 1'b1;
      word_index <= 1'b0;
    end else if (fault_flush && sinking) begin
      words_left <= '0;
      last_word_q <= 1'b0;
      words_zero_q <= 1'b1;
      if (pkt_ready) out_valid <= 1'b0;
    end else if (header_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b1;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      words_left <= load_hdr.len;
      last_word_q <= load_hdr.len == plen_t'(1);
      words_zero_q <= load_hdr.len == '0;
      word_index <= 1'b0;
    end else if (sink_load) begin
      words_left <= entry_len;
      last_word_q <= entry_len == plen_t'(1);
      words_zero_q <= entry_len == '0;
      word_index <= 1'b0;
      if (pkt_ready) out_valid <= 1'b0;
    end else if (payload_load) begin
      out_valid <= 1'b1;
      out_sop <= 1'b0;
      out_eop <= last_word_q;
      out_bad <= last_word_q && (rd_bad || padding);
      words_left <= words_left - plen_t'(1);
      last_word_q <= words_left == plen_t'(2);
      words_zero_q <= last_word_q;
      word_index <= !row_done;
    end else if (sink_word) begin
      words_left <= words_left - plen_t'(1);
      last_word_q <= words_left == plen_t'(2);
      words_zero_q <= last_word_q;
      word_index <= !row_done;
      if (pkt_ready) out_valid <= 1'b0;
    end else if (pkt_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_load) begin
      out_data <= load_hdr;
      out_cells <= cells_of(load_hdr.len);
      out_crc <= '0;
      cur_q <= load_q;
      cur_cells <= cells_of(load_hdr.len);
      cur_record <= {load_hdr.route, load_hdr.fseq};
    end else if (payload_load) begin
      out_data <= padding ? '0 : word_index ? rd_row[ROW_W-1:WORD_W] : rd_row[WORD_W-1:0];
      out_crc  <= padding ? '0 : rd_crc;
    end
  end

  always_ff @(posedge clk) begin
    if (sink_load) begin
      sink_q <= entry_q;
      sink_cells <= cells_of(entry_len);
      sink_record <= entry_record;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_rst) sinking <= 1'b0;
    else if (fault_flush || sink_end) sinking <= 1'b0;
    else if (sink_load) sinking <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (unit_rst) padding <= 1'b0;
    else if (fault_flush && !words_zero_q && !sinking) padding <= 1'b1;
    else if (payload_load && last_word_q) padding <= 1'b0;
  end

  // TRANSMITTER PORT
  // A port reset flushes the packet being sent together with the transmitter's own copy, so
  // nothing is offered while it lasts and the next packet starts from its header.
  assign pkt_valid = out_valid && !port_reset;
  assign pkt_data = out_data;
  assign pkt_sop = out_sop;
  assign pkt_cells = out_cells;
  assign pkt_eop = out_eop;
  assign pkt_bad = out_bad;
  assign pkt_crc = out_crc;
  assign word_taken = pkt_valid && pkt_ready;

  always_ff @(posedge clk) begin
    if (unit_rst) cur_open <= 1'b0;
    else if (header_load) cur_open <= 1'b1;
    else if (word_taken && out_eop) cur_open <= 1'b0;
  end

  // FREED CELLS
  // A packet whose cells were moved to the flush count by a buffer fault does not free them
  // again when its last word is taken.
  logic out_condemned;

  assign stream_free = word_taken && out_eop && !out_condemned;

  always_ff @(posedge clk) begin
    if (unit_rst) out_condemned <= 1'b0;
    else if (fault_flush && ((out_valid && !(word_taken && out_eop)) || !words_zero_q))
      out_condemned <= 1'b1;
    else if (word_taken && out_eop) out_condemned <= 1'b0;
  end

  // LOST IN A FLUSH
  assign cur_lost = port_reset ? (cur_open || sinking) : (!words_zero_q && !padding);
  assign lost_q = sinking ? sink_q : cur_q;
  assign lost_record = sinking ? sink_record : cur_record;

  // The transmitter is reset a cycle before this unit, so a packet that ended in that cycle
  // went into its reset and is lost as well.
  logic ended_last;

  always_ff @(posedge clk) begin
    if (unit_rst) ended_last <= 1'b0;
    else ended_last <= word_taken && out_eop;
  end

  always_ff @(posedge clk) begin
    if (word_taken && out_eop) begin
      end_q <= cur_q;
      end_record <= cur_record;
    end
  end

  assign end_lost = port_reset && ended_last;

endmodule
