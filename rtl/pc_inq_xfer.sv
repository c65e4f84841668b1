// Granted packets of one input, sent to the crossbar in grant order.
module pc_inq_xfer
  import pc_pkg::*;
#(
    parameter  int CELL_W = IN_CELL_W,
    localparam int DEPTH  = XFER_PEND,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    // GRANTS
    input logic                 push_valid,
    input logic    [CELL_W-1:0] push_cell,
    input header_t              push_hdr,
    input port_t                push_dest,
    input iq_t                  push_q,

    // DISCARDS
    input  logic               discard_push,
    input  logic  [CELL_W-1:0] discard_cell,
    input  plen_t              discard_len,
    input  iq_t                discard_q,
    output logic               discard_busy,

    // BUFFER READ
    output logic                  rd_start,
    output logic  [   CELL_W-1:0] rd_cell,
    output plen_t                 rd_len,
    output logic                  rd_discard,
    input  logic                  rd_start_ready,
    input  logic                  rd_valid,
    output logic                  rd_ready,
    input  logic  [    ROW_W-1:0] rd_row,
    input  logic  [ROW_WORDS-1:0] rd_wmask,
    input  logic                  rd_last,
    input  logic                  rd_bad,
    input  logic  [  CRC32_W-1:0] rd_crc,

    // FREED CELLS
    output pkt_cells_t xfer_freed,
    output iq_t        xfer_freed_q,
    output pkt_cells_t discard_freed,
    output iq_t        discard_freed_q,

    // CROSSBAR
    output logic                  beat_valid,
    input  logic                  beat_ready,
    output logic  [    ROW_W-1:0] beat_data,
    output logic  [ROW_WORDS-1:0] beat_wmask,
    output logic                  beat_sop,
    output logic                  beat_eop,
    output logic                  beat_bad,
    output logic  [  CRC32_W-1:0] beat_crc,
    output port_t                 beat_port,
    output logic                  xfer_done
);

  localparam int OWED_W = CNT_W + 1;

  logic flush;
  logic [CELL_W-1:0] entry_cell[DEPTH];
  header_t entry_hdr[DEPTH];
  port_t entry_dest[DEPTH];
  iq_t entry_q[DEPTH];
  logic [PTR_W-1:0] push_ptr;
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] start_ptr;
  logic [CNT_W-1:0] started;
  logic [CNT_W-1:0] pending;  // granted and not finished
  logic running;  // header beat taken, eop not yet
  logic closing;  // ending a transfer cut by a port reset
  port_t running_dest;
  logic start_wanted;
  logic start_taken;
  logic discard_taken;
  logic header_beat;
  logic normal_valid;
  logic normal_handshake;
  logic eop_handshake;
  logic close_pending;
  logic close_handshake;
  logic [CNT_W-1:0] cancelled;
  logic [OWED_W-1:0] owed;
  logic discard_pending;
  logic [CELL_W-1:0] discard_cell_q;
  plen_t discard_len_q;
  iq_t discard_queue;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign flush = !rst_n || soft_rst;

  // GRANT ORDER FIFO
  always_ff @(posedge clk) begin
    if (push_valid && !flush) begin
      entry_cell[push_ptr] <= push_cell;
      entry_hdr[push_ptr] <= push_hdr;
      entry_dest[push_ptr] <= push_dest;
      entry_q[push_ptr] <= push_q;
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      push_ptr  <= '0;
      head_ptr  <= '0;
      start_ptr <= '0;
      pending   <= '0;
      started   <= '0;
    end else begin
      if (push_valid) push_ptr <= next_ptr(push_ptr);
      if (eop_handshake) head_ptr <= next_ptr(head_ptr);
      if (start_taken) start_ptr <= next_ptr(start_ptr);
      pending <= pending + CNT_W'(push_valid) - CNT_W'(eop_handshake);
      started <= started + CNT_W'(start_taken) - CNT_W'(eop_handshake);
    end
  end

  // READ STARTS
  // Transfers start their reads ahead of the beats, so the next packet's rows are on their way
  // while the current one still streams. Discards use the read port only when no transfer wants it.
  assign start_wanted = !flush && (started != pending);
  assign start_taken = start_wanted && rd_start_ready;
  assign discard_taken = !flush && !start_wanted && discard_pending && rd_start_ready;
  assign rd_start = start_taken || discard_taken;
  assign rd_discard = discard_taken;
  assign rd_cell = start_wanted ? entry_cell[start_ptr] : discard_cell_q;
  assign rd_len = start_wanted ? entry_hdr[start_ptr].len : discard_len_q;

  always_ff @(posedge clk) begin
    if (flush) begin
      discard_pending <= 1'b0;
    end else if (discard_push) begin
      discard_pending <= 1'b1;
    end else if (discard_taken) begin
      discard_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (discard_push) begin
      discard_cell_q <= discard_cell;
      discard_len_q  <= discard_len;
      discard_queue  <= discard_q;
    end
  end

  assign discard_busy = discard_pending;
  assign discard_freed = discard_taken ? cells_of(discard_len_q) : '0;
  assign discard_freed_q = discard_queue;

  // BEATS
  assign header_beat = !running && (pending != '0);
  assign normal_valid = !flush && !close_pending && (running ? rd_valid : header_beat);
  assign normal_handshake = normal_valid && beat_ready;
  assign eop_handshake = normal_handshake && running && rd_last;
  assign rd_ready = !flush && !close_pending && running && beat_ready;
  assign xfer_freed = eop_handshake ? cells_of(entry_hdr[head_ptr].len) : '0;
  assign xfer_freed_q = entry_q[head_ptr];

  always_ff @(posedge clk) begin
    if (flush) begin
      running <= 1'b0;
    end else if (normal_handshake) begin
      running <= !(running && rd_last);
    end
  end

  always_ff @(posedge clk) begin
    if (normal_handshake && !running) running_dest <= entry_dest[head_ptr];
  end

  // RESET CLOSE
  // A transfer cut by a port reset still ends on the crossbar with an eop and bad beat, so the
  // output is not left waiting. This state and the owed done count survive the soft reset.
  assign closing = close_pending || (soft_rst && running);
  assign close_handshake = closing && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_pending <= 1'b0;
    end else begin
      close_pending <= closing && !beat_ready;
    end
  end

  always_comb begin
    beat_valid = normal_valid || closing;
    beat_port  = running_dest;
    beat_data  = rd_row;
    beat_wmask = rd_wmask;
    beat_sop   = 1'b0;
    beat_eop   = rd_last;
    beat_bad   = rd_bad;
    beat_crc   = rd_crc;
    if (closing) begin
      beat_data  = '0;
      beat_wmask = ROW_WORDS'(1);
      beat_eop   = 1'b1;
      beat_bad   = 1'b1;
      beat_crc   = '0;
    end else if (!running) begin
      beat_port  = entry_dest[head_ptr];
      beat_data  = ROW_W'(entry_hdr[head_ptr]);
      beat_wmask = '0;
      beat_sop   = 1'b1;
      beat_eop   = 1'b0;
      beat_bad   = 1'b0;
    end
  end

  // DONE REPORTS
  // Grants that a port reset cancels before their header beat are reported as done one per
  // cycle, so the allocator's outstanding count stays right. Nothing is sent for them.
  assign cancelled = soft_rst ? (pending - CNT_W'(running) + CNT_W'(push_valid)) : '0;
  assign xfer_done = eop_handshake || close_handshake || (owed != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + OWED_W'(cancelled) + OWED_W'(eop_handshake || close_handshake)
          - OWED_W'(xfer_done);
    end
  end

endmodule
