// Cell buffer: linked packet queues over a SECDED-protected data RAM.
module pc_cbuf
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    parameter int NQ = NIQ,
    parameter unit_e UNIT = UNIT_INQ,  // source of error events
    parameter bit LINK_MACRO = 1'b1,  // links and free list on macros, not flops
    localparam int CELL_W = $clog2(CELLS),
    localparam int QW = $clog2(NQ)
) (
    input logic clk,
    input logic rst_n,
    input logic srst,  // synchronous flush of every queue, held for one or more cycles
    output logic ready,  // free list built, enqueue allowed
    // ENQUEUE, the commit point of a new packet
    input logic enq_valid,
    input logic [QW-1:0] enq_q,
    input header_t enq_hdr,
    // WRITE, payload rows of the packet last enqueued, in order
    input logic wr_valid,
    input logic [ROW_W-1:0] wr_row,
    input logic wr_end,  // trailer, may come before all rows when the packet was aborted
    input logic wr_bad,
    input logic [CRC32_W-1:0] wr_crc,
    // QUEUE STATE
    output logic [NQ-1:0] head_valid,
    output header_t [NQ-1:0] head_hdr,
    output cell_cnt_t [NQ-1:0] q_cells,
    output cell_cnt_t [NQ-1:0] q_pkts,
    output cell_cnt_t free_cells,
    output logic release_valid,  // a cell joins free_cells at the end of the cycle
    output logic [QW-1:0] release_q,  // queue named by the read that freed the cell
    // DEQUEUE, the head packet of deq_q leaves its queue
    input logic deq_valid,
    input logic [QW-1:0] deq_q,
    output logic [NQ-1:0][CELL_W-1:0] head_cell,  // handle of each head packet
    // READ, stream a dequeued packet and free its cells
    input logic rd_start,
    input logic [CELL_W-1:0] rd_cell,
    input plen_t rd_len,
    input logic rd_discard,  // with rd_start, free the cells without reading
    input logic [QW-1:0] rd_q,  // with rd_start, returned with each cell of the read
    output logic rd_start_ready,
    output logic rd_valid,
    input logic rd_ready,
    output logic [ROW_W-1:0] rd_row,
    output logic [ROW_WORDS-1:0] rd_wmask,
    output logic rd_last,
    output logic rd_bad,  // with rd_last
    output logic [CRC32_W-1:0] rd_crc,  // with rd_last
    // ERRORS
    output err_event_t err,
    output logic fault,  // pointer or audit failure, answered by a flush
    input logic [RESIDENCY_W-1:0] residency  // cell age limit, units of 4,096 cycles
);

  localparam int ROWS_W = $clog2(MAX_PKT_CELLS * CELL_ROWS + 1);
  localparam int CODE_WORD_W = WORD_W + pc_secded_pkg::check_bits(WORD_W);
  localparam int DATA_CODE_W = ROW_WORDS * CODE_WORD_W;
  localparam int LINK_CODE_W = CELL_W + pc_secded_pkg::check_bits(CELL_W);
  localparam int TRAILER_W = ROWS_W + PKT_CELLS_W + 1 + CRC32_W;
  localparam int TRAILER_CODE_W = TRAILER_W + pc_secded_pkg::check_bits(TRAILER_W);
  localparam int COUNT_W = CELL_W + 1;
  localparam int NSOURCE = 7;  // events that cannot wait
  localparam int RELEASE_DELAY = 3;

  logic reset_n;  // port reset or flush
  logic list_ready;
  logic read_ready;

  // Nothing is taken while the flush is asserted or the free list rebuilds. The ready outputs
  // leave the reset and the flush out, so they come from registers alone. A commit or read
  // start in a reset cycle is lost with the reset, and the caller must not make one in a flush
  // cycle.
  assign reset_n = rst_n && !srst;
  assign ready = list_ready;
  assign rd_start_ready = read_ready && ready;

  // FREE LIST
  logic pop;
  logic [CELL_W-1:0] pop_cell;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic pop_cell_valid;
  logic [COUNT_W-1:0] list_count;
  pkt_cells_t deq_cells;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push;
  logic [CELL_W-1:0] push_cell;
  logic rebuild_valid;
  logic [CELL_W-1:0] rebuild_cell;
  logic [CELLS-1:0] owned;
  err_event_t list_err;
  logic list_fault;
  pkt_cells_t enq_cells;
  logic pop_ahead;

  assign enq_cells = cells_of(enq_hdr.len);
  assign pop = enq_valid || pop_ahead;

  pc_cbuf_free #(
      .CELLS(CELLS),
      .MACRO(LINK_MACRO)
  ) u_free (
      .clk(clk),
      .rst_n(reset_n),
      .ready(list_ready),
      .rebuild_valid(rebuild_valid),
      .rebuild_cell(rebuild_cell),
      .pop(pop),
      .pop_cell_valid(pop_cell_valid),
      .pop_cell(pop_cell),
      .push(push),
      .push_cell(push_cell),
      .count(list_count),
      .owned(owned),
      .residency(residency),
      .err(list_err),
      .fault(list_fault)
  );

  // QUEUES
  logic event_busy;  // an event that cannot wait goes out
  logic cell_scrub_ready;
  logic packet_scrub_ready;
  logic data_scrub_busy;
  err_event_t queue_link_err;
  err_event_t header_err;
  err_event_t packet_scrub_err;
  logic packet_scrub_fault;

  pc_cbuf_queue #(
      .CELLS(CELLS),
      .NQ(NQ),
      .MACRO(LINK_MACRO)
  ) u_queue (
      .clk(clk),
      .rst_n(reset_n),
      .enq_valid(enq_valid),
      .enq_q(enq_q),
      .enq_hdr(enq_hdr),
      .enq_cell(pop_cell),
      .enq_cells(enq_cells),
      .deq_valid(deq_valid),
      .deq_q(deq_q),
      .deq_cells(deq_cells),
      .head_valid(head_valid),
      .head_hdr(head_hdr),
      .head_cell(head_cell),
      .q_cells(q_cells),
      .q_pkts(q_pkts),
      .link_err(queue_link_err),
      .hdr_err(header_err),
      .rebuild_valid(rebuild_valid),
      .rebuild_cell(rebuild_cell),
      .owned(owned),
      .scrub_ready(packet_scrub_ready),
      .scrub_err(packet_scrub_err),
      .scrub_fault(packet_scrub_fault)
  );

  // WRITER
  // The next cell is popped with the first row of the current one and linked behind it,
  // so a commit and a pop for rows never fall in one cycle.
  logic write_active;
  logic [CELL_W-1:0] write_first;
  logic [CELL_W-1:0] write_cell;  // cell of the next row
  logic [CELL_W-1:0] write_next;  // cell popped for the row after the current cell
  logic [ROWS_W-1:0] write_rows;
  logic [ROWS_W-1:0] write_total_rows;
  pkt_cells_t write_total_cells;
  pkt_cells_t write_taken;
  logic row_write;
  logic write_end;
  logic [ROWS_W-2:0] write_cell_index;
  logic [ROWS_W-1:0] final_rows;
  logic [TRAILER_W-1:0] trailer;
  logic [TRAILER_CODE_W-1:0] trailer_code;
  logic [DATA_CODE_W-1:0] row_code;

  assign row_write = wr_valid && write_active;
  assign write_end = wr_end && write_active;
  assign write_cell_index = write_rows[ROWS_W-1:1];
  assign pop_ahead = row_write && !write_rows[0] && !write_end &&
      ({1'b0, write_cell_index} + ROWS_W'(1) < ROWS_W'(write_total_cells));

  assign final_rows = write_rows + ROWS_W'(row_write);
  assign trailer = {final_rows, write_taken, wr_bad || (final_rows < write_total_rows), wr_crc};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      write_active <= 1'b0;
    end else begin
      if (write_end) write_active <= 1'b0;
      if (enq_valid) write_active <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      write_first <= pop_cell;
      write_cell <= pop_cell;
      write_rows <= '0;
      write_total_rows <= ROWS_W'(({1'b0, enq_hdr.len} + 7'd1) >> 1);
      write_total_cells <= enq_cells;
      write_taken <= pkt_cells_t'(1);
    end else if (row_write) begin
      write_rows <= write_rows + ROWS_W'(1);
      if (write_rows[0]) write_cell <= write_next;
    end
    if (pop_ahead) begin
      write_next  <= pop_cell;
      write_taken <= write_taken + pkt_cells_t'(1);
    end
  end

  for (genvar index = 0; index < ROW_WORDS; index++) begin : g_row_enc
    pc_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data(wr_row[index*WORD_W+:WORD_W]),
        .code(row_code[index*CODE_WORD_W+:CODE_WORD_W])
    );
  end

  pc_secded_enc #(
      .DATA_W(TRAILER_W)
  ) u_trailer_enc (
      .data(trailer),
      .code(trailer_code)
  );

  // RAMS
  logic data_rd_en;
  logic [CELL_W:0] data_rd_addr;
  logic read_linked;
  logic [CELL_W-1:0] read_near_cell;
  logic [DATA_CODE_W-1:0] data_rd_data;
  logic link_rd_en;
  logic [CELL_W-1:0] link_rd_addr;
  logic [LINK_CODE_W-1:0] link_rd_data;
  logic trailer_rd_en;
  logic [CELL_W-1:0] trailer_rd_addr;
  logic [TRAILER_CODE_W-1:0] trailer_rd_data;

  // The writer and the reader have the data RAM ports first. The scrub takes the rest.
  logic [CELL_W:0] row_addr;
  logic data_scrub_rd_en;
  logic [CELL_W:0] data_scrub_rd_addr;
  logic data_scrub_wr_en;
  logic [CELL_W:0] data_scrub_wr_addr;
  logic [DATA_CODE_W-1:0] data_scrub_wr_data;
  err_event_t data_scrub_err;

  assign row_addr = {write_cell, write_rows[0]};

  pc_ram_2p #(
      .DEPTH(CELLS * CELL_ROWS),
      .WIDTH(DATA_CODE_W)
  ) u_data (
      .clk(clk),
      .wr_en(row_write || data_scrub_wr_en),
      .wr_addr(row_write ? row_addr : data_scrub_wr_addr),
      .wr_data(row_write ? row_code : data_scrub_wr_data),
      .rd_en(data_rd_en || data_scrub_rd_en),
      .rd_addr(data_rd_en ? data_rd_addr : data_scrub_rd_addr),
      .rd_data(data_rd_data)
  );

  pc_cbuf_data_scrub #(
      .CELLS(CELLS)
  ) u_data_scrub (
      .clk(clk),
      .rst_n(reset_n),
      .row_write(row_write),
      .row_write_addr(row_addr),
      .reader_rd_en(data_rd_en),
      .reader_rd_addr({read_near_cell, data_rd_addr[0]}),
      .reader_rd_linked(read_linked),
      .pop(pop),
      .pop_cell(pop_cell),
      .push(push),
      .push_cell(push_cell),
      .owned(owned),
      .rd_en(data_scrub_rd_en),
      .rd_addr(data_scrub_rd_addr),
      .rd_data(data_rd_data),
      .wr_en(data_scrub_wr_en),
      .wr_addr(data_scrub_wr_addr),
      .wr_data(data_scrub_wr_data),
      .report_busy(data_scrub_busy),
      .err(data_scrub_err)
  );

  // CELL LINKS
  // The rebuild has the ports first, then the writer and the reader. The scrub takes the rest.
  logic scrub_rd_en;
  logic [CELL_W-1:0] scrub_rd_addr;
  logic scrub_wr_en;
  logic [CELL_W-1:0] scrub_wr_addr;
  logic [LINK_CODE_W-1:0] scrub_wr_data;
  logic link_taken;
  logic [CELL_W-1:0] link_taken_addr;
  logic link_wr_en;
  logic [CELL_W-1:0] link_wr_addr;
  logic [LINK_CODE_W-1:0] link_wr_data;
  err_event_t cell_scrub_err;
  logic cell_scrub_fault;

  pc_cbuf_link_write #(
      .CELLS(CELLS)
  ) u_link_write (
      .rebuild_valid(rebuild_valid),
      .rebuild_cell(rebuild_cell),
      .owner_valid(pop_ahead),
      .owner_addr(write_cell),
      .owner_cell(pop_cell),
      .scrub_valid(scrub_wr_en),
      .scrub_addr(scrub_wr_addr),
      .scrub_code(scrub_wr_data),
      .taken(link_taken),
      .taken_addr(link_taken_addr),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W),
      .MACRO(LINK_MACRO)
  ) u_link (
      .clk(clk),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en(link_rd_en || scrub_rd_en),
      .rd_addr(link_rd_en ? link_rd_addr : scrub_rd_addr),
      .rd_data(link_rd_data)
  );

  pc_cbuf_scrub #(
      .CELLS(CELLS),
      .SPACE(2'b00)
  ) u_scrub (
      .clk(clk),
      .rst_n(reset_n),
      .enable(!rebuild_valid),
      .user_rd_en(link_rd_en),
      .user_rd_addr(read_near_cell),
      .user_rd_linked(read_linked),
      .user_wr_en(link_taken),
      .user_wr_addr(link_taken_addr),
      .rd_en(scrub_rd_en),
      .rd_addr(scrub_rd_addr),
      .rd_data(link_rd_data),
      .wr_en(scrub_wr_en),
      .wr_addr(scrub_wr_addr),
      .wr_data(scrub_wr_data),
      .owned(owned),
      .report_ready(cell_scrub_ready),
      .err(cell_scrub_err),
      .fault(cell_scrub_fault)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(TRAILER_CODE_W)
  ) u_trailer (
      .clk(clk),
      .wr_en(write_end),
      .wr_addr(write_first),
      .wr_data(trailer_code),
      .rd_en(trailer_rd_en),
      .rd_addr(trailer_rd_addr),
      .rd_data(trailer_rd_data)
  );

  // CHAIN TAGS
  // Each cell taken records the cell whose link names it, and a first cell records itself.
  logic tag_rd_en;
  logic [CELL_W-1:0] tag_rd_addr;
  logic [LINK_CODE_W-1:0] tag_rd_data;
  logic [CELL_W-1:0] tag_cell;
  logic [LINK_CODE_W-1:0] tag_code;

  assign tag_cell = enq_valid ? pop_cell : write_cell;

  pc_secded_enc #(
      .DATA_W(CELL_W)
  ) u_tag_enc (
      .data(tag_cell),
      .code(tag_code)
  );

  pc_ram_2p #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_tag (
      .clk(clk),
      .wr_en(pop),
      .wr_addr(pop_cell),
      .wr_data(tag_code),
      .rd_en(tag_rd_en),
      .rd_addr(tag_rd_addr),
      .rd_data(tag_rd_data)
  );

  // READER
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic free_count;
  err_event_t data_err;
  err_event_t trailer_err;
  err_event_t read_link_err;
  err_event_t chain_err;

  pc_cbuf_read #(
      .CELLS(CELLS)
  ) u_read (
      .clk(clk),
      .rst_n(reset_n),
      .rd_start(rd_start && ready && !srst),
      .rd_cell(rd_cell),
      .rd_len(rd_len),
      .rd_discard(rd_discard),
      .rd_start_ready(read_ready),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_row(rd_row),
      .rd_wmask(rd_wmask),
      .rd_last(rd_last),
      .rd_bad(rd_bad),
      .rd_crc(rd_crc),
      .write_active(write_active),
      .write_first(write_first),
      .write_rows(write_rows),
      .write_end(write_end),
      .write_trailer(trailer_code),
      .data_rd_en(data_rd_en),
      .data_rd_addr(data_rd_addr),
      .rd_linked(read_linked),
      .rd_near_cell(read_near_cell),
      .data_rd_data(data_rd_data),
      .link_rd_en(link_rd_en),
      .link_rd_addr(link_rd_addr),
      .link_rd_data(link_rd_data),
      .trailer_rd_en(trailer_rd_en),
      .trailer_rd_addr(trailer_rd_addr),
      .trailer_rd_data(trailer_rd_data),
      .owned(owned),
      .tag_rd_en(tag_rd_en),
      .tag_rd_addr(tag_rd_addr),
      .tag_rd_data(tag_rd_data),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_count(free_count),
      .data_err(data_err),
      .trailer_err(trailer_err),
      .link_err(read_link_err),
      .chain_err(chain_err)
  );

  // RETURNS TO THE FREE LIST
  assign push = free_valid;
  assign push_cell = free_cell;

  // FREE AND RESERVED COUNTS
  // A released cell is counted free only once the prefetch can hand it out, so a commit
  // that the count allows never waits for the free-list RAM.
  logic [RELEASE_DELAY-1:0] release_line;
  cell_cnt_t reserved_cells;  // committed by count, not yet popped

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      free_cells <= '0;
      release_line <= '0;
      reserved_cells <= '0;
    end else begin
      release_line <= {release_line[RELEASE_DELAY-2:0], free_count};
      // The commit select comes after the adders, since enq_valid arrives late in the cycle.
      if (rebuild_valid) begin
        free_cells <= free_cells + cell_cnt_t'(1);
      end else if (enq_valid) begin
        free_cells <= free_cells + cell_cnt_t'(release_line[RELEASE_DELAY-1]) -
            cell_cnt_t'(enq_cells);
      end else begin
        free_cells <= free_cells + cell_cnt_t'(release_line[RELEASE_DELAY-1]);
      end
      reserved_cells <= reserved_cells + (enq_valid ? cell_cnt_t'(enq_cells) : '0) -
          cell_cnt_t'(pop) - cell_cnt_t'(free_count && !free_valid);
    end
  end

  // RELEASES BY QUEUE
  // The reader takes a new read only after the last cell of the one before, so the queue of
  // the read in progress names each cell it frees, and the name follows the cell down the
  // release line.
  logic [QW-1:0] read_q;
  logic [RELEASE_DELAY-1:0][QW-1:0] release_line_q;

  always_ff @(posedge clk) begin
    if (rd_start && rd_start_ready && !srst) read_q <= rd_q;
    release_line_q <= {release_line_q[RELEASE_DELAY-2:0], read_q};
  end

  assign release_valid = release_line[RELEASE_DELAY-1];
  assign release_q = release_line_q[RELEASE_DELAY-1];

  // ERROR EVENTS
  // Events of the reader, the queue fetch and the free list happen once and cannot wait, so
  // the most severe of them goes out. A scrub can read its row again, so its event waits for
  // a cycle with no other event, the cell-link scrub first and the data scrub last.
  function automatic int severity(input logic valid, input err_e code);
    if (!valid) return 0;
    case (code)
      ERR_PTR_DBE, ERR_AUDIT_POP, ERR_AUDIT_PUSH, ERR_AUDIT_LOST, ERR_AUDIT_LINK, ERR_AUDIT_AGE:
      return 6;
      ERR_DESC_DBE: return 5;
      ERR_DATA_DBE: return 4;
      ERR_PTR_SBE: return 3;
      ERR_DESC_SBE: return 2;
      default: return 1;
    endcase
  endfunction

  err_event_t [NSOURCE-1:0] source_err;
  err_event_t chosen_err;
  err_event_t scrub_err;
  logic [NSOURCE-1:0][2:0] source_level;
  logic [NSOURCE-1:0] source_wins;

  assign source_err = {
    chain_err, list_err, queue_link_err, read_link_err, header_err, trailer_err, data_err
  };

  // Every pair is compared at once, and a tie goes to the lower source.
  always_comb begin
    for (int source = 0; source < NSOURCE; source++) begin
      source_level[source] = 3'(severity(source_err[source].valid, source_err[source].code));
    end
    for (int source = 0; source < NSOURCE; source++) begin
      source_wins[source] = source_err[source].valid;
      for (int other = 0; other < NSOURCE; other++) begin
        if (other < source && source_level[other] >= source_level[source]) begin
          source_wins[source] = 1'b0;
        end
        if (other > source && source_level[other] > source_level[source]) begin
          source_wins[source] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    event_busy = 1'b0;
    chosen_err = '0;
    for (int source = 0; source < NSOURCE; source++) begin
      event_busy = event_busy || source_err[source].valid;
    end
    for (int source = 0; source < NSOURCE; source++) begin
      if (source_wins[source]) chosen_err = chosen_err | source_err[source];
    end
  end

  assign cell_scrub_ready = !event_busy;
  assign packet_scrub_ready = !event_busy && !cell_scrub_err.valid;
  assign data_scrub_busy = event_busy || cell_scrub_err.valid || packet_scrub_err.valid;

  always_comb begin
    if (cell_scrub_err.valid) scrub_err = cell_scrub_err;
    else if (packet_scrub_err.valid) scrub_err = packet_scrub_err;
    else scrub_err = data_scrub_err;
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      err   <= '0;
      fault <= 1'b0;
    end else begin
      err <= event_busy ? chosen_err : scrub_err;
      err.unit <= UNIT;
      fault <= list_fault || cell_scrub_fault || packet_scrub_fault ||
          (chain_err.valid && chain_err.code == ERR_AUDIT_LINK) ||
          (queue_link_err.valid && queue_link_err.code == ERR_PTR_DBE) ||
          (read_link_err.valid && read_link_err.code == ERR_PTR_DBE);
    end
  end

endmodule
