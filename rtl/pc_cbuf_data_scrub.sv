// Background scrub of the pc_cbuf data rows, in the RAM slots that the writer and reader leave.
module pc_cbuf_data_scrub
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    localparam int CELL_W = $clog2(CELLS),
    localparam int ROWS = CELLS * CELL_ROWS,
    localparam int ROW_AW = $clog2(ROWS),
    localparam int WORD_CHECK_W = pc_secded_pkg::check_bits(WORD_W),
    localparam int CODE_WORD_W = WORD_W + WORD_CHECK_W,
    localparam int DATA_CODE_W = ROW_WORDS * CODE_WORD_W
) (
    input logic clk,
    input logic rst_n,
    // OWNER ACCESSES THIS CYCLE
    input logic row_write,
    input logic [ROW_AW-1:0] row_write_addr,
    input logic reader_rd_en,
    input logic [ROW_AW-1:0] reader_rd_addr,
    input logic reader_rd_linked,  // reader_rd_addr is not known early, so any read blocks
    // CELLS TAKEN AND FREED
    input logic pop,
    input logic [CELL_W-1:0] pop_cell,
    input logic push,
    input logic [CELL_W-1:0] push_cell,
    input logic [CELLS-1:0] owned,
    // SCRUB ACCESSES
    output logic rd_en,
    output logic [ROW_AW-1:0] rd_addr,
    input logic [DATA_CODE_W-1:0] rd_data,
    output logic wr_en,
    output logic [ROW_AW-1:0] wr_addr,
    output logic [DATA_CODE_W-1:0] wr_data,
    // ERRORS
    input logic report_busy,  // another event goes out this cycle, so err is not taken
    output err_event_t err
);

  typedef enum logic [1:0] {
    SCRUB_SEEK,
    SCRUB_LAND,
    SCRUB_CHECK,
    SCRUB_FIX
  } scrub_e;

  scrub_e state;
  logic [ROW_AW-1:0] row;  // visited now
  logic [CELL_W-1:0] row_cell;
  logic [ROWS-1:0] written;  // row written since its cell was taken
  logic eligible;
  logic stale;  // the row was freed, taken or rewritten since it was read
  logic touched;
  logic [DATA_CODE_W-1:0] code;

  assign row_cell = row[ROW_AW-1:1];

  // Rows not yet written hold whatever the cell held before, so only written rows of cells
  // in use are checked.
  assign eligible = written[row] && owned[row_cell];
  assign touched = (row_write && row_write_addr == row) || (pop && pop_cell == row_cell) ||
      (push && push_cell == row_cell);

  // OWNER ACCESSES OF THE LAST CYCLE
  // The walk decides from registered copies of the owner's accesses, so that the reader's
  // start and the writer's address end at these flops and at the RAM enables below.
  logic reader_read_last;
  logic row_write_last;
  logic [ROW_AW-1:0] row_write_addr_last;
  logic pop_last;
  logic [CELL_W-1:0] pop_cell_last;
  logic push_last;
  logic [CELL_W-1:0] push_cell_last;
  logic touched_last;
  logic stale_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_read_last <= 1'b0;
      row_write_last <= 1'b0;
      pop_last <= 1'b0;
      push_last <= 1'b0;
    end else begin
      reader_read_last <= reader_rd_en;
      row_write_last <= row_write;
      pop_last <= pop;
      push_last <= push;
    end
  end

  always_ff @(posedge clk) begin
    row_write_addr_last <= row_write_addr;
    pop_cell_last <= pop_cell;
    push_cell_last <= push_cell;
  end

  assign touched_last = (row_write_last && row_write_addr_last == row) ||
      (pop_last && pop_cell_last == row_cell) || (push_last && push_cell_last == row_cell);
  assign stale_now = stale || touched_last;

  // READ
  // A read is offered in every cycle until one lands. The RAM enable alone sees the reader and
  // the writer of this cycle, and the walk learns a cycle later whether its read was taken. The
  // macros return random data when a read meets a write of the same row, so a read in a cycle
  // that touched the row does not land.
  logic offer;
  logic landed;

  assign landed  = (state == SCRUB_LAND) && eligible && !reader_read_last && !touched_last;
  assign offer   = ((state == SCRUB_SEEK) || (state == SCRUB_LAND && !landed)) && eligible;
  assign rd_en   = offer && !reader_rd_en && !(row_write && row_write_addr == row);
  assign rd_addr = row;

  // CHECK
  logic [ROW_WORDS-1:0][WORD_W-1:0] word;
  logic [ROW_WORDS-1:0][WORD_CHECK_W-1:0] word_syndrome;
  logic [ROW_WORDS-1:0] word_single;
  logic [ROW_WORDS-1:0] word_double;
  logic row_single;
  logic row_double;
  logic found;
  logic report;
  logic accepted;  // the event went out in the last cycle

  for (genvar index = 0; index < ROW_WORDS; index++) begin : g_word
    pc_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .code(code[index*CODE_WORD_W+:CODE_WORD_W]),
        .data(word[index]),
        .syndrome(word_syndrome[index]),
        .single_error(word_single[index]),
        .double_error(word_double[index])
    );
  end

  assign row_double = |word_double;
  assign row_single = !row_double && (|word_single);
  assign found = (state == SCRUB_CHECK) && !stale_now && !accepted && (row_single || row_double);
  assign report = found && !report_busy;

  // WRITE BACK
  // The writer and a reader of the same row both outrank the write-back, which waits.
  logic wrote;

  assign wr_en = (state == SCRUB_FIX) && !wrote && !stale_now && !touched && !row_write &&
      !(reader_rd_en && (reader_rd_linked || reader_rd_addr == row));
  assign wr_addr = row;

  for (genvar index = 0; index < ROW_WORDS; index++) begin : g_enc
    pc_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data(word[index]),
        .code(wr_data[index*CODE_WORD_W+:CODE_WORD_W])
    );
  end

  // STATE
  logic advance;

  always_comb begin
    case (state)
      SCRUB_SEEK: advance = !eligible;
      SCRUB_CHECK: advance = stale_now || (row_double && accepted) || !(row_single || row_double);
      SCRUB_FIX: advance = wrote || stale_now;
      default: advance = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SCRUB_SEEK;
      row <= '0;
      stale <= 1'b0;
      accepted <= 1'b0;
      wrote <= 1'b0;
    end else begin
      case (state)
        SCRUB_SEEK: if (offer) state <= SCRUB_LAND;
        SCRUB_LAND: begin
          if (landed) state <= SCRUB_CHECK;
          else if (!eligible) state <= SCRUB_SEEK;
        end
        SCRUB_CHECK: begin
          if (advance) state <= SCRUB_SEEK;
          else if (accepted) state <= SCRUB_FIX;
        end
        default: if (advance) state <= SCRUB_SEEK;
      endcase
      if (advance) row <= row + ROW_AW'(1);
      stale <= (state == SCRUB_CHECK || state == SCRUB_FIX) && !advance && stale_now;
      accepted <= report;
      wrote <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (landed) code <= rd_data;
  end

  // WRITTEN ROWS
  // A row found with a double error is left for the reader to poison and is not reported
  // again, so it drops out of the scrub until its cell is taken anew.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (pop) begin
        written[{pop_cell, 1'b0}] <= 1'b0;
        written[{pop_cell, 1'b1}] <= 1'b0;
      end
      if (accepted && row_double && !stale_now) written[row] <= 1'b0;
      if (row_write) written[row_write_addr] <= 1'b1;
    end
  end

  // ERRORS
  always_comb begin
    logic second;
    second = !word_double[0] && (word_double[1] || !word_single[0]);
    err = '0;
    err.valid = found;
    err.code = row_double ? ERR_DATA_DBE : ERR_DATA_SBE;
    err.addr = ERR_ADDR_W'(row);
    err.syndrome = ERR_SYND_W'(word_syndrome[second]);
  end

endmodule
