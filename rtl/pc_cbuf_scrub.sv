// Background scrub of one link RAM of pc_cbuf, in the slots that its owner leaves idle.
module pc_cbuf_scrub
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    parameter logic [1:0] SPACE = 2'b00,  // error address space of this RAM
    localparam int CELL_W = $clog2(CELLS),
    localparam int CHECK_W = pc_secded_pkg::check_bits(CELL_W),
    localparam int CODE_W = CELL_W + CHECK_W
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    // OWNER ACCESSES THIS CYCLE
    input logic user_rd_en,
    input logic [CELL_W-1:0] user_rd_addr,
    input logic user_rd_linked,  // user_rd_addr is not known early, so any read blocks
    input logic user_wr_en,
    input logic [CELL_W-1:0] user_wr_addr,
    // SCRUB ACCESSES
    output logic rd_en,
    output logic [CELL_W-1:0] rd_addr,
    input logic [CODE_W-1:0] rd_data,
    output logic wr_en,
    output logic [CELL_W-1:0] wr_addr,
    output logic [CODE_W-1:0] wr_data,
    input logic [CELLS-1:0] owned,
    input logic report_ready,  // err goes out this cycle
    output err_event_t err,
    output logic fault
);

  logic [CELL_W-1:0] cursor;  // next entry to read
  logic [CELL_W-1:0] entry;  // entry held in code for check, report and write-back
  logic [CODE_W-1:0] code;
  logic asked;  // a read of cursor was offered in the last cycle
  logic checking;
  logic report_valid;
  logic accepted;  // the event went out in the last cycle
  logic fixable;
  logic fix_valid;
  logic wrote;

  // OWNER ACCESSES OF THE LAST CYCLE
  // The walk decides only from registered copies of the owner's accesses, so the owner's
  // address and arbitration paths end at these flops and at the RAM enables below.
  logic owner_read;
  logic owner_write;
  logic [CELL_W-1:0] owner_write_addr;
  logic cursor_hit;
  logic entry_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_read  <= 1'b0;
      owner_write <= 1'b0;
    end else begin
      owner_read  <= user_rd_en;
      owner_write <= user_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    owner_write_addr <= user_wr_addr;
  end

  assign cursor_hit = owner_write && owner_write_addr == cursor;
  assign entry_hit  = owner_write && owner_write_addr == entry;

  // READ
  // A read is offered in every walking cycle until one lands, since the owner may take the
  // port in any cycle. The macros return random data when a read meets a write of the same
  // word, so a read in the cycle of an owner write to its entry does not land.
  logic walking;
  logic landing;

  assign walking = !report_valid && !fix_valid;
  assign landing = walking && asked && !owner_read && !cursor_hit;
  assign rd_en   = enable && walking && !landing;
  assign rd_addr = cursor;

  always_ff @(posedge clk) begin
    if (landing) begin
      code  <= rd_data;
      entry <= cursor;
    end
  end

  // CHECK
  logic [CELL_W-1:0] data;
  logic [CHECK_W-1:0] syndrome;
  logic single;
  logic double;
  logic found;
  logic report;
  logic owned_double;

  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .code(code),
      .data(data),
      .syndrome(syndrome),
      .single_error(single),
      .double_error(double)
  );

  // An entry that the owner rewrote after the read holds a fresh code, so it is skipped.
  assign found = checking && !entry_hit && (single || double);
  assign report = report_valid && !accepted && !entry_hit;
  assign owned_double = report && report_ready && double && owned[entry];

  // WRITE BACK
  // A free cell's entry with a double error gets the null codeword, as the rebuild writes.
  logic [CELL_W-1:0] fix_data;

  assign fix_data = double ? '0 : data;
  assign wr_en = fix_valid && !wrote && !entry_hit && !user_wr_en &&
      !(user_rd_en && (user_rd_linked || user_rd_addr == entry));
  assign wr_addr = entry;

  pc_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .data(fix_data),
      .code(wr_data)
  );

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor <= '0;
      asked <= 1'b0;
      checking <= 1'b0;
      report_valid <= 1'b0;
      accepted <= 1'b0;
      fixable <= 1'b0;
      fix_valid <= 1'b0;
      wrote <= 1'b0;
    end else begin
      asked <= rd_en;
      checking <= landing;
      accepted <= enable && report && report_ready;
      fixable <= !owned_double;
      wrote <= wr_en;
      if (landing) cursor <= cursor + CELL_W'(1);

      if (found) begin
        report_valid <= 1'b1;
      end else if (accepted || entry_hit) begin
        report_valid <= 1'b0;
      end

      if (report_valid && accepted && fixable && !entry_hit) begin
        fix_valid <= 1'b1;
      end else if (wrote || entry_hit) begin
        fix_valid <= 1'b0;
      end
    end
  end

  // ERRORS
  assign fault = enable && owned_double;

  always_comb begin
    err = '0;
    if (enable && report) begin
      err.valid = 1'b1;
      err.code = !double ? ERR_PTR_SBE : owned[entry] ? ERR_PTR_DBE : ERR_FREE_LINK;
      err.addr = {SPACE, (ERR_ADDR_W - 2)'(entry)};
      err.syndrome = ERR_SYND_W'(syndrome);
    end
  end

endmodule
