// Read side of pc_cbuf: streams a dequeued packet's rows, or discards it, and frees its cells.
module pc_cbuf_read
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    localparam int CELL_W = $clog2(CELLS),
    localparam int ROWS_W = $clog2(MAX_PKT_CELLS * CELL_ROWS + 1),
    localparam int DATA_CODE_W = ROW_WORDS * (WORD_W + pc_secded_pkg::check_bits(WORD_W)),
    localparam int LINK_CODE_W = CELL_W + pc_secded_pkg::check_bits(CELL_W),
    localparam int TRAILER_W = ROWS_W + PKT_CELLS_W + 1 + CRC32_W,
    localparam int TRAILER_CODE_W = TRAILER_W + pc_secded_pkg::check_bits(TRAILER_W)
) (
    input logic clk,
    input logic rst_n,
    // START
    input logic rd_start,
    input logic [CELL_W-1:0] rd_cell,
    input plen_t rd_len,
    input logic rd_discard,
    output logic rd_start_ready,
    // ROW STREAM
    output logic rd_valid,
    input logic rd_ready,
    output logic [ROW_W-1:0] rd_row,
    output logic [ROW_WORDS-1:0] rd_wmask,
    output logic rd_last,
    output logic rd_bad,
    output logic [CRC32_W-1:0] rd_crc,
    // WRITER STATE
    input logic write_active,
    input logic [CELL_W-1:0] write_first,
    input logic [ROWS_W-1:0] write_rows,  // rows already in the RAM
    input logic write_end,
    input logic [TRAILER_CODE_W-1:0] write_trailer,
    // RAM READ PORTS
    output logic data_rd_en,
    output logic [CELL_W:0] data_rd_addr,
    output logic rd_linked,  // the data and link reads take their cell from the link read
    output logic [CELL_W-1:0] rd_near_cell,  // their cell otherwise, from registers
    input logic [DATA_CODE_W-1:0] data_rd_data,
    output logic link_rd_en,
    output logic [CELL_W-1:0] link_rd_addr,
    input logic [LINK_CODE_W-1:0] link_rd_data,
    output logic trailer_rd_en,
    output logic [CELL_W-1:0] trailer_rd_addr,
    input logic [TRAILER_CODE_W-1:0] trailer_rd_data,
    // CHAIN CHECK
    input logic [CELLS-1:0] owned,
    output logic tag_rd_en,
    output logic [CELL_W-1:0] tag_rd_addr,
    input logic [LINK_CODE_W-1:0] tag_rd_data,  // code of the cell that linked to the cell read
    // FREED CELLS
    output logic free_valid,  // a cell goes back to the ring
    output logic [CELL_W-1:0] free_cell,
    output logic free_count,  // a cell of the packet's length is released
    // ERRORS
    output err_event_t data_err,
    output err_event_t trailer_err,
    output err_event_t link_err,
    output err_event_t chain_err
);

  localparam int CODE_WORD_W = WORD_W + pc_secded_pkg::check_bits(WORD_W);
  localparam int TRAILER_CHECK_W = pc_secded_pkg::check_bits(TRAILER_W);
  localparam int LINK_CHECK_W = pc_secded_pkg::check_bits(CELL_W);
  localparam int WORD_CHECK_W = pc_secded_pkg::check_bits(WORD_W);
  localparam int FIFO_DEPTH = 3;
  localparam int FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int TRAILER_BAD = CRC32_W;
  localparam int TRAILER_TAKEN = CRC32_W + 1;
  localparam int TRAILER_ROWS = CRC32_W + 1 + PKT_CELLS_W;
  localparam logic [1:0] ERR_SPACE_CELL_LINK = 2'b00;
  localparam logic [1:0] ERR_SPACE_TRAILER = 2'b01;
  localparam logic [1:0] ERR_SPACE_TAG = 2'b11;

  // ISSUE STATE
  logic busy;
  logic discard;
  logic live;  // the writer is still on this packet
  logic known;  // trailer held in trailer_code
  logic trailer_landing;  // trailer RAM read issued last cycle
  logic odd_length;
  logic [CELL_W-1:0] first_cell;
  logic [CELL_W-1:0] current_cell;
  logic [ROWS_W-1:0] next_row;  // next cell when discarding
  logic [ROWS_W-1:0] total_rows;
  pkt_cells_t total_cells;
  logic [TRAILER_CODE_W-1:0] trailer_code;

  logic start;
  logic view_discard;
  logic view_live;
  logic view_known;
  logic view_odd;
  logic [CELL_W-1:0] view_first;
  logic [ROWS_W-1:0] view_row;
  logic [ROWS_W-1:0] view_total_rows;
  pkt_cells_t view_total_cells;

  assign rd_start_ready = !busy;
  assign start = rd_start && rd_start_ready;

  // The start cycle already issues, from the request itself.
  always_comb begin
    if (start) begin
      view_discard = rd_discard;
      view_live = write_active && (rd_cell == write_first);
      view_known = 1'b0;
      view_odd = rd_len[0];
      view_first = rd_cell;
      view_row = '0;
      view_total_rows = ROWS_W'(({1'b0, rd_len} + 7'd1) >> 1);
      view_total_cells = cells_of(rd_len);
    end else begin
      view_discard = discard;
      view_live = live;
      view_known = known;
      view_odd = odd_length;
      view_first = first_cell;
      view_row = next_row;
      view_total_rows = total_rows;
      view_total_cells = total_cells;
    end
  end

  // Rows written, from the held trailer. Its errors are reported once, at the output.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRAILER_W-1:0] held_trailer;
  logic [TRAILER_CHECK_W-1:0] held_syndrome;
  logic held_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic held_double;
  logic [ROWS_W-1:0] written_rows;
  pkt_cells_t taken_cells;  // cells popped for the packet, the rest were never taken

  pc_secded_dec #(
      .DATA_W(TRAILER_W)
  ) u_held_dec (
      .code(trailer_code),
      .data(held_trailer),
      .syndrome(held_syndrome),
      .single_error(held_single),
      .double_error(held_double)
  );

  // An uncorrectable trailer counts every row as written.
  assign written_rows = held_double ? view_total_rows : held_trailer[TRAILER_ROWS+:ROWS_W];
  assign taken_cells  = held_double ? view_total_cells : held_trailer[TRAILER_TAKEN+:PKT_CELLS_W];

  // Link to the next cell, read when the previous cell was freed. The scrub shares the read
  // port, so the word is held here rather than on the RAM output.
  logic link_landing;
  logic [LINK_CODE_W-1:0] link_held;
  logic [LINK_CODE_W-1:0] link_code;
  logic [CELL_W-1:0] link_cell;
  logic [LINK_CHECK_W-1:0] link_syndrome;
  logic link_single;
  logic link_double;

  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_link_dec (
      .code(link_code),
      .data(link_cell),
      .syndrome(link_syndrome),
      .single_error(link_single),
      .double_error(link_double)
  );

  assign link_code = link_landing ? link_rd_data : link_held;

  always_ff @(posedge clk) begin
    if (!rst_n) link_landing <= 1'b0;
    else link_landing <= link_rd_en;
  end

  always_ff @(posedge clk) begin
    if (link_landing) link_held <= link_rd_data;
  end

  // ROW AND CELL DECISION
  logic stage1_valid;
  logic [FIFO_CW-1:0] fifo_count;
  logic [ROWS_W-2:0] cell_index;
  logic first_row_of_cell;
  logic last_row;
  logic last_cell;
  logic null_row;
  logic kept;
  logic allowed;
  logic credit;
  logic issue;
  logic step;
  logic link_used;
  logic [CELL_W-1:0] row_cell;

  always_comb begin
    cell_index = view_discard ? (ROWS_W - 1)'(view_row) : view_row[ROWS_W-1:1];
    first_row_of_cell = view_discard || !view_row[0];
    last_row = view_row == view_total_rows - ROWS_W'(1);
    last_cell = {1'b0, cell_index} == ROWS_W'(view_total_cells) - ROWS_W'(1);
    null_row = !view_discard && view_known && (view_row >= written_rows);

    // Cell 0 always stays with the packet, since it holds the descriptor.
    kept = (cell_index == '0) || !view_known || ({1'b0, cell_index} < ROWS_W'(taken_cells));

    if (view_discard) allowed = !view_live && (cell_index == '0 || view_known);
    else if (view_live) allowed = (view_row < write_rows) && !last_row;
    else allowed = view_known || (cell_index == '0);

    credit = (FIFO_CW'(stage1_valid) + fifo_count) < FIFO_CW'(FIFO_DEPTH);
    issue  = (busy || start) && !view_discard && allowed && credit;
    step   = (busy || start) && view_discard && allowed;

    if (cell_index == '0) row_cell = view_first;
    else if (first_row_of_cell) row_cell = link_cell;
    else row_cell = current_cell;
  end

  // LINK FOLLOWED
  // A start cycle reads row 0 of its first cell and follows no link, so the link is decided
  // from the held request alone. This keeps the request inputs off the path into err.
  logic [ROWS_W-2:0] held_index;
  pkt_cells_t held_taken_cells;
  logic held_kept;
  logic held_allowed;

  assign held_taken_cells = held_double ? total_cells : held_trailer[TRAILER_TAKEN+:PKT_CELLS_W];

  always_comb begin
    held_index = discard ? (ROWS_W - 1)'(next_row) : next_row[ROWS_W-1:1];
    held_kept  = !known || ({1'b0, held_index} < ROWS_W'(held_taken_cells));
    if (discard) held_allowed = !live && known;
    else if (live) held_allowed = (next_row < write_rows) && (next_row != total_rows - ROWS_W'(1));
    else held_allowed = known;
    link_used = busy && (discard || credit) && held_allowed && (held_index != '0) &&
        (discard || !next_row[0]) && held_kept;
  end

  // The scrubs compare their write-back with these, so the link decode stays off their paths.
  assign rd_linked = (cell_index != '0) && first_row_of_cell;
  assign rd_near_cell = (cell_index == '0) ? view_first : current_cell;

  // RAM READS AND FREES
  logic cell_done;
  logic release_cell;
  logic chain_broken;  // a link left its packet, set until the flush
  logic chain_fail;

  assign cell_done = step || (issue && (view_row[0] || last_row));
  assign release_cell = cell_done && kept;

  assign data_rd_en = issue && !null_row;
  assign data_rd_addr = {row_cell, view_row[0]};
  assign trailer_rd_en = start && !view_live;
  assign trailer_rd_addr = rd_cell;
  assign link_rd_en = release_cell;
  assign link_rd_addr = row_cell;

  // Frees wait a cycle for the chain check of their cell. Once a link has left its packet no
  // cell is freed or counted, so the flush finds every cell it must rebuild.
  logic free_valid_q;
  logic free_count_q;
  logic [CELL_W-1:0] free_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_count_q <= 1'b0;
    end else begin
      free_valid_q <= release_cell;
      free_count_q <= cell_done;
    end
  end

  always_ff @(posedge clk) begin
    free_cell_q <= row_cell;
  end

  assign free_valid = free_valid_q && !chain_broken && !chain_fail;
  assign free_cell  = free_cell_q;
  assign free_count = free_count_q && !chain_broken && !chain_fail;

  // CHAIN CHECK
  // Every cell but a first one records the cell that linked to it when it was taken. A link
  // followed here must name an owned cell that records the cell just left.
  logic chain_valid;
  logic chain_discard;
  logic broken_packet;
  logic chain_owned;
  logic [CELL_W-1:0] chain_from;
  logic [CELL_W-1:0] chain_to;
  logic [CELL_W-1:0] tag_cell;
  logic [LINK_CHECK_W-1:0] tag_syndrome;
  logic tag_single;
  logic tag_double;
  logic tag_fixed;  // the tag held one flipped bit and the check passed on the corrected value

  // A single error is corrected before the compare, so it neither fails a good link nor
  // passes a bad one. A double error fails the check.
  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_tag_dec (
      .code(tag_rd_data),
      .data(tag_cell),
      .syndrome(tag_syndrome),
      .single_error(tag_single),
      .double_error(tag_double)
  );

  assign tag_rd_en   = link_used;
  assign tag_rd_addr = link_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_valid  <= 1'b0;
      chain_broken <= 1'b0;
    end else begin
      chain_valid <= link_used;
      if (chain_fail) chain_broken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    chain_discard <= view_discard;
    chain_owned <= owned[link_cell];
    chain_from  <= current_cell;
    chain_to    <= link_cell;
  end

  assign chain_fail = chain_valid && !chain_broken &&
      !(chain_owned && !tag_double && tag_cell == chain_from && chain_to != chain_from);
  assign tag_fixed = chain_valid && !chain_broken && !chain_fail && tag_single;

  always_comb begin
    chain_err = '0;
    chain_err.valid = chain_fail || tag_fixed;
    if (chain_fail) begin
      chain_err.code = ERR_AUDIT_LINK;
      chain_err.addr = ERR_ADDR_W'(chain_from);
      chain_err.syndrome = ERR_SYND_W'(chain_to);
    end else begin
      chain_err.code = ERR_PTR_SBE;
      chain_err.addr = {ERR_SPACE_TAG, (ERR_ADDR_W - 2)'(chain_to)};
      chain_err.syndrome = ERR_SYND_W'(tag_syndrome);
    end
  end

  // ISSUE STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      live <= 1'b0;
      known <= 1'b0;
      trailer_landing <= 1'b0;
    end else begin
      trailer_landing <= trailer_rd_en;
      if (start) begin
        busy  <= 1'b1;
        live  <= view_live && !write_end;
        known <= view_live && write_end;
      end else begin
        if (live && write_end) begin
          live  <= 1'b0;
          known <= 1'b1;
        end
        if (trailer_landing) known <= 1'b1;
      end
      if ((issue && last_row) || (step && last_cell)) busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      discard <= rd_discard;
      odd_length <= view_odd;
      first_cell <= rd_cell;
      total_rows <= view_total_rows;
      total_cells <= view_total_cells;
      next_row <= '0;
    end
    if (issue || step) begin
      next_row <= view_row + ROWS_W'(1);
      current_cell <= row_cell;
    end
    if ((start && view_live && write_end) || (!start && live && write_end)) begin
      trailer_code <= write_trailer;
    end else if (trailer_landing) begin
      trailer_code <= trailer_rd_data;
    end
  end

  assign link_err.valid = link_used && (link_single || link_double);
  assign link_err.code = link_double ? ERR_PTR_DBE : ERR_PTR_SBE;
  assign link_err.unit = unit_e'(0);
  assign link_err.addr = {ERR_SPACE_CELL_LINK, (ERR_ADDR_W - 2)'(current_cell)};
  assign link_err.syndrome = ERR_SYND_W'(link_syndrome);

  // LANDING STAGE
  logic stage1_null;
  logic stage1_last;
  logic stage1_attached;  // the trailer travels with the row
  logic stage1_from_ram;  // that trailer is on the trailer RAM output now
  logic [ROW_WORDS-1:0] stage1_wmask;
  logic [ROWS_W-1:0] stage1_row;
  logic [CELL_W:0] stage1_addr;
  logic [CELL_W-1:0] stage1_first;

  always_ff @(posedge clk) begin
    if (!rst_n) stage1_valid <= 1'b0;
    else stage1_valid <= issue;
  end

  always_ff @(posedge clk) begin
    stage1_null <= null_row;
    stage1_last <= last_row;
    stage1_attached <= !view_live;
    stage1_from_ram <= start && !view_live;
    stage1_wmask <= (last_row && view_odd) ? ROW_WORDS'(1) : '1;
    stage1_row <= view_row;
    stage1_addr <= data_rd_addr;
    stage1_first <= view_first;
  end

  // CORRECTION
  // Rows are corrected as they land, so the outputs come straight from the head register.
  logic [TRAILER_CODE_W-1:0] land_trailer_code;
  logic [ROW_WORDS-1:0][WORD_W-1:0] word;
  logic [ROW_WORDS-1:0][WORD_CHECK_W-1:0] word_syndrome;
  logic [ROW_WORDS-1:0] word_single;
  logic [ROW_WORDS-1:0] word_double;
  logic [TRAILER_W-1:0] trailer;
  logic [TRAILER_CHECK_W-1:0] trailer_syndrome;
  logic trailer_single;
  logic trailer_double;

  assign land_trailer_code = stage1_from_ram ? trailer_rd_data : trailer_code;

  for (genvar index = 0; index < ROW_WORDS; index++) begin : g_word
    pc_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .code(data_rd_data[index*CODE_WORD_W+:CODE_WORD_W]),
        .data(word[index]),
        .syndrome(word_syndrome[index]),
        .single_error(word_single[index]),
        .double_error(word_double[index])
    );
  end

  pc_secded_dec #(
      .DATA_W(TRAILER_W)
  ) u_trailer_dec (
      .code(land_trailer_code),
      .data(trailer),
      .syndrome(trailer_syndrome),
      .single_error(trailer_single),
      .double_error(trailer_double)
  );

  // Rows of an aborted packet that were never written carry no data and raise no error. A null
  // row was not read, so its RAM output is masked here rather than before the decoders.
  logic empty_row;
  logic land_single;
  logic land_double;
  logic second;

  assign empty_row = stage1_null || (stage1_attached && !trailer_double &&
                                     stage1_row >= trailer[TRAILER_ROWS+:ROWS_W]);
  assign land_double = !empty_row && (|word_double);
  assign land_single = !empty_row && (|word_single);
  assign second = !word_double[0] && (word_double[1] || !word_single[0]);

  // OUTPUT FIFO
  // Entries shift towards slot 0, which drives the outputs.
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [ROW_WORDS-1:0] wmask;
    logic last;
    logic bad;  // every cause but the poison of earlier rows, with last only
    logic [CRC32_W-1:0] crc;
    logic row_single;
    logic row_double;
    logic [WORD_CHECK_W-1:0] row_syndrome;
    logic [CELL_W:0] addr;
    logic trailer_single;
    logic trailer_double;
    logic [TRAILER_CHECK_W-1:0] trailer_syndrome;
    logic [CELL_W-1:0] first;
  } entry_t;

  entry_t land_entry;
  entry_t [FIFO_DEPTH-1:0] slot;
  entry_t [FIFO_DEPTH-1:0] shifted;
  entry_t head;
  logic [FIFO_CW-1:0] fifo_next;
  logic [FIFO_CW-1:0] fill_index;
  logic pop;

  always_comb begin
    land_entry.row = empty_row ? '0 : word;
    land_entry.wmask = stage1_wmask;
    land_entry.last = stage1_last;
    land_entry.bad = stage1_last && (trailer[TRAILER_BAD] || trailer_double || land_double ||
                                     chain_fail || broken_packet);
    land_entry.crc = trailer[CRC32_W-1:0];
    land_entry.row_single = land_single;
    land_entry.row_double = land_double;
    land_entry.row_syndrome = word_syndrome[second];
    land_entry.addr = stage1_addr;
    land_entry.trailer_single = trailer_single;
    land_entry.trailer_double = trailer_double;
    land_entry.trailer_syndrome = trailer_syndrome;
    land_entry.first = stage1_first;
  end

  // The packet being read when the chain check fails ends bad. Its last row is issued with or
  // after the cell that failed, so it lands no earlier than the failure.
  always_ff @(posedge clk) begin
    if (!rst_n) broken_packet <= 1'b0;
    else if (stage1_valid && stage1_last) broken_packet <= 1'b0;
    else if (chain_fail && !chain_discard) broken_packet <= 1'b1;
  end

  // Issue holds back on count, so a landing row always finds a free slot.
  assign fill_index = fifo_count - FIFO_CW'(pop);
  assign fifo_next = fill_index + FIFO_CW'(stage1_valid);
  assign shifted = {entry_t'('0), slot[FIFO_DEPTH-1:1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= '0;
      rd_valid   <= 1'b0;
    end else begin
      fifo_count <= fifo_next;
      rd_valid   <= fifo_next != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      if (stage1_valid && fill_index == FIFO_CW'(index)) slot[index] <= land_entry;
      else if (pop) slot[index] <= shifted[index];
    end
  end

  // ROW STREAM
  logic poison;
  logic row_single;
  logic row_double;

  assign head = slot[0];
  assign pop = rd_valid && rd_ready;
  assign rd_row = head.row;
  assign rd_wmask = head.wmask;
  assign rd_last = head.last;
  assign rd_crc = head.crc;
  assign rd_bad = head.bad || (head.last && poison);
  assign row_single = head.row_single;
  assign row_double = head.row_double;

  always_ff @(posedge clk) begin
    if (!rst_n) poison <= 1'b0;
    else if (pop) poison <= !head.last && (poison || row_double);
  end

  // OUTPUT ERRORS
  always_comb begin
    data_err = '0;
    data_err.valid = pop && (row_single || row_double);
    data_err.code = row_double ? ERR_DATA_DBE : ERR_DATA_SBE;
    data_err.addr = ERR_ADDR_W'(head.addr);
    data_err.syndrome = ERR_SYND_W'(head.row_syndrome);

    trailer_err = '0;
    trailer_err.valid = pop && head.last && (head.trailer_single || head.trailer_double);
    trailer_err.code = head.trailer_double ? ERR_DESC_DBE : ERR_DESC_SBE;
    trailer_err.addr = {ERR_SPACE_TRAILER, (ERR_ADDR_W - 2)'(head.first)};
    trailer_err.syndrome = ERR_SYND_W'(head.trailer_syndrome);
  end

endmodule
