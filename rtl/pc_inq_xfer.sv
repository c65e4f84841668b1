// Granted packets of one input, sent to the crossbar in grant order.
module pc_inq_xfer
  import pc_pkg::*;
#(
    parameter  int CELL_W = IN_CELL_W,
    localparam int DEPTH  = XFER_PEND,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1),
    localparam int DROP_DEPTH = XFER_PEND,  // a flagged grant per request in flight
    localparam int DROP_PTR_W = $clog2(DROP_DEPTH),
    localparam int DROP_CNT_W = $clog2(DROP_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic soft_rst_next,  // loaded into soft_rst at this edge
    input logic buf_flush,  // the buffer drops every packet, granted ones end bad

    // GRANTS
    input logic                 push_valid,
    input logic    [CELL_W-1:0] push_cell,
    input header_t              push_hdr,
    input port_t                push_dest,
    input iq_t                  push_q,

    // DISCARDS, heads dropped by the queues or by a flagged grant
    input  logic               discard_push,
    input  logic  [CELL_W-1:0] discard_cell,
    input  plen_t              discard_len,
    input  iq_t                discard_q,
    output logic               discard_busy,  // a dropped head waits for the read port

    // BUFFER READ
    output logic                  rd_start,
    output logic  [   CELL_W-1:0] rd_cell,
    output plen_t                 rd_len,
    output logic                  rd_discard,
    output iq_t                   rd_q,
    input  logic                  rd_start_ready,
    input  logic                  rd_valid,
    output logic                  rd_ready,
    input  logic  [    ROW_W-1:0] rd_row,
    input  logic  [ROW_WORDS-1:0] rd_wmask,
    input  logic                  rd_last,
    input  logic                  rd_bad,
    input  logic  [  CRC32_W-1:0] rd_crc,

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
  localparam int HEADER_W = $bits(header_t);
  localparam int PART_W = BEAT_SELECT_W;
  localparam int HEADER_PARTS = HEADER_W / PART_W;
  localparam int ROW_PARTS = ROW_W / PART_W;
  localparam int HEADER_COPIES = HEADER_PARTS + 1;  // the last one drives the narrow outputs
  localparam int ROW_COPIES = ROW_PARTS + 1;

  logic flush;
  logic [CELL_W-1:0] entry_cell[DEPTH];
  header_t entry_hdr[DEPTH];
  port_t entry_dest[DEPTH];
  iq_t entry_q[DEPTH];
  logic [DEPTH-1:0] entry_null;  // granted before a buffer flush
  logic [PTR_W-1:0] push_ptr;
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] head_ptr_next;
  header_t head_hdr;  // entry at head_ptr, registered
  port_t head_dest;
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
  logic normal_base;  // a beat to offer, before any reset
  logic normal_handshake;
  logic eop_handshake;
  logic head_null;
  logic close_pending;
  logic close_handshake;
  logic [CNT_W-1:0] cancelled;
  logic [OWED_W-1:0] owed;
  logic [CELL_W-1:0] drop_cell[DROP_DEPTH];
  plen_t drop_len[DROP_DEPTH];
  iq_t drop_q[DROP_DEPTH];
  logic [DROP_PTR_W-1:0] drop_write;
  logic [DROP_PTR_W-1:0] drop_read;
  logic [DROP_CNT_W-1:0] drop_count;
  logic running_next;
  logic close_pending_next;
  logic head_null_next;
  (* keep *) logic [HEADER_COPIES-1:0] send_header;  // a header beat, copy per part of the row
  (* keep *) logic [ROW_COPIES-1:0] send_row;  // a row beat, copy per part of the row

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  function automatic logic [DROP_PTR_W-1:0] next_drop(input logic [DROP_PTR_W-1:0] ptr);
    return (ptr == DROP_PTR_W'(DROP_DEPTH - 1)) ? '0 : ptr + DROP_PTR_W'(1);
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

  // Entries granted before a buffer flush lose their rows. Each still ends on the crossbar
  // with its header beat and a bad eop beat, because the output has counted it.
  always_ff @(posedge clk) begin
    if (flush) begin
      entry_null <= '0;
    end else begin
      if (buf_flush) entry_null <= '1;
      if (push_valid) entry_null[push_ptr] <= 1'b0;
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
      if (buf_flush) begin
        start_ptr <= push_ptr;
        started   <= pending - CNT_W'(eop_handshake);
      end else begin
        if (start_taken) start_ptr <= next_ptr(start_ptr);
        started <= started + CNT_W'(start_taken) - CNT_W'(eop_handshake);
      end
      pending <= pending + CNT_W'(push_valid) - CNT_W'(eop_handshake);
    end
  end

  // READ STARTS
  // Transfers start their reads ahead of the beats, so the next packet's rows are on their way
  // while the current one still streams. Discards use the read port only when no transfer wants it.
  assign start_wanted = !flush && !buf_flush && (started != pending);
  assign start_taken = start_wanted && rd_start_ready;
  assign discard_taken = !flush && !buf_flush && !start_wanted && drop_count != '0
      && rd_start_ready;
  assign rd_start = start_taken || discard_taken;
  assign rd_discard = discard_taken;
  assign rd_cell = start_wanted ? entry_cell[start_ptr] : drop_cell[drop_read];
  assign rd_len = start_wanted ? entry_hdr[start_ptr].len : drop_len[drop_read];
  assign rd_q = start_wanted ? entry_q[start_ptr] : drop_q[drop_read];

  // DROPPED HEADS
  always_ff @(posedge clk) begin
    if (flush || buf_flush) begin
      drop_write <= '0;
      drop_read  <= '0;
      drop_count <= '0;
    end else begin
      if (discard_push) drop_write <= next_drop(drop_write);
      if (discard_taken) drop_read <= next_drop(drop_read);
      drop_count <= drop_count + DROP_CNT_W'(discard_push) - DROP_CNT_W'(discard_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (discard_push) begin
      drop_cell[drop_write] <= discard_cell;
      drop_len[drop_write]  <= discard_len;
      drop_q[drop_write]    <= discard_q;
    end
  end

  assign discard_busy = drop_count != '0;

  // HEAD ENTRY
  // The entry at the head pointer is kept in registers, loaded with the pointer, so the beat
  // outputs do not wait for a select by the pointer. A grant written to the new head entry in
  // the same cycle is taken directly.
  assign head_ptr_next = flush ? '0 : (eop_handshake ? next_ptr(head_ptr) : head_ptr);

  always_ff @(posedge clk) begin
    if (push_valid && !flush && push_ptr == head_ptr_next) begin
      head_hdr  <= push_hdr;
      head_dest <= push_dest;
    end else begin
      head_hdr  <= entry_hdr[head_ptr_next];
      head_dest <= entry_dest[head_ptr_next];
    end
  end

  always_comb begin
    if (flush) head_null_next = 1'b0;
    else if (push_valid && push_ptr == head_ptr_next) head_null_next = 1'b0;
    else if (buf_flush) head_null_next = 1'b1;
    else head_null_next = entry_null[head_ptr_next];
  end

  always_ff @(posedge clk) head_null <= head_null_next;

  // BEATS
  assign header_beat = !running && (pending != '0);
  assign normal_base = running ? (head_null || rd_valid) : header_beat;
  assign normal_valid = !flush && !close_pending && normal_base;
  assign normal_handshake = normal_valid && beat_ready;
  assign eop_handshake = normal_handshake && running && (head_null || rd_last);
  assign rd_ready = !flush && !close_pending && running && !head_null && beat_ready;

  always_comb begin
    if (flush) begin
      running_next = 1'b0;
    end else if (normal_handshake) begin
      running_next = !eop_handshake;
    end else begin
      running_next = running;
    end
  end

  always_ff @(posedge clk) running <= running_next;

  always_ff @(posedge clk) begin
    if (normal_handshake && !running) running_dest <= head_dest;
  end

  // RESET CLOSE
  // A transfer cut by a port reset still ends on the crossbar with an eop and bad beat, so the
  // output is not left waiting. This state and the owed done count survive the soft reset.
  assign closing = close_pending || (soft_rst && running);
  assign close_handshake = closing && beat_ready;

  always_comb begin
    if (!rst_n) begin
      close_pending_next = 1'b0;
    end else begin
      close_pending_next = closing && !beat_ready;
    end
  end

  always_ff @(posedge clk) close_pending <= close_pending_next;

  // BEAT SELECTS
  // The beat is chosen by registers of its own, loaded from the next state, because the outputs
  // leave behind the clock tree and have no time for a decode of the state. Each copy drives
  // one part of the row, and synthesis must keep them apart. The port reset of the next cycle
  // is taken in too: the crossbar keeps only a transfer that has started before the reset
  // cycle, so the input must close it, and start none, in that very cycle.
  always_ff @(posedge clk) begin
    send_header <= {HEADER_COPIES{!running_next && !close_pending_next}};
    send_row <= {ROW_COPIES{running_next && !close_pending_next && !head_null_next
        && !soft_rst_next}};
  end

  always_comb begin
    beat_valid = close_pending || (soft_rst ? running : (rst_n && normal_base));
    beat_port  = running_dest;
    for (int part = 0; part < ROW_PARTS; part++) begin
      beat_data[part*PART_W+:PART_W] = send_row[part] ? rd_row[part*PART_W+:PART_W] : '0;
    end
    for (int part = 0; part < HEADER_PARTS; part++) begin
      if (send_header[part]) beat_data[part*PART_W+:PART_W] = head_hdr[part*PART_W+:PART_W];
    end
    beat_wmask = ROW_WORDS'(1);
    beat_sop   = 1'b0;
    beat_eop   = 1'b1;
    beat_bad   = 1'b1;
    beat_crc   = '0;
    if (send_row[ROW_PARTS]) begin
      beat_wmask = rd_wmask;
      beat_eop   = rd_last;
      beat_bad   = rd_bad;
      beat_crc   = rd_crc;
    end else if (send_header[HEADER_PARTS]) begin
      beat_port  = head_dest;
      beat_wmask = '0;
      beat_sop   = 1'b1;
      beat_eop   = 1'b0;
      beat_bad   = 1'b0;
    end
  end

  // DONE REPORTS
  // Every done is reported from the count, one per cycle, so the crossbar's ready and the port
  // reset reach no output of the unit. A transfer is reported in the cycle after its eop beat.
  // Grants that a port reset cancels before their header beat are reported the same way, so
  // the allocator's outstanding count stays right. Nothing is sent for them.
  assign cancelled = soft_rst ? (pending - CNT_W'(running) + CNT_W'(push_valid)) : '0;
  assign xfer_done = owed != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + OWED_W'(cancelled) + OWED_W'(eop_handshake || close_handshake)
          - OWED_W'(xfer_done);
    end
  end

endmodule
