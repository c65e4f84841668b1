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

  logic [CELL_W-1:0] entry;  // visited now
  logic landing;
  logic fix_valid;
  logic [CELL_W-1:0] fix_data;
  logic touched;  // the owner writes the entry this cycle

  assign touched = user_wr_en && user_wr_addr == entry;

  // The macros return random data when a read meets a write of the same word.
  assign rd_en = enable && !landing && !fix_valid && !user_rd_en && !touched;
  assign rd_addr = entry;

  // CHECK
  logic [CELL_W-1:0] data;
  logic [CHECK_W-1:0] syndrome;
  logic single;
  logic double;
  logic found;
  logic held;
  logic found_single;
  logic free_double;
  logic owned_double;

  pc_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .code(rd_data),
      .data(data),
      .syndrome(syndrome),
      .single_error(single),
      .double_error(double)
  );

  // An event that cannot go out this cycle is dropped and the entry read again.
  assign found = landing && !touched && (single || double);
  assign held = found && !report_ready;
  assign found_single = found && report_ready && !double;
  assign free_double = found && report_ready && double && !owned[entry];
  assign owned_double = found && report_ready && double && owned[entry];

  // WRITE BACK
  // A free entry's entry gets the null codeword, which is what the rebuild writes.
  assign wr_en = fix_valid && !user_wr_en &&
      !(user_rd_en && (user_rd_linked || user_rd_addr == entry));
  assign wr_addr = entry;

  pc_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .data(fix_data),
      .code(wr_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry <= '0;
      landing <= 1'b0;
      fix_valid <= 1'b0;
    end else begin
      landing <= rd_en;
      if (found_single || free_double) begin
        fix_valid <= 1'b1;
      end else if ((landing && !held) || (fix_valid && (wr_en || touched))) begin
        fix_valid <= 1'b0;
        entry <= entry + CELL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found_single) fix_data <= data;
    else if (free_double) fix_data <= '0;
  end

  // ERRORS
  assign fault = enable && owned_double;

  always_comb begin
    err = '0;
    if (enable && found) begin
      err.valid = 1'b1;
      err.code = !double ? ERR_PTR_SBE : owned[entry] ? ERR_PTR_DBE : ERR_FREE_LINK;
      err.addr = {SPACE, (ERR_ADDR_W - 2)'(entry)};
      err.syndrome = ERR_SYND_W'(syndrome);
    end
  end

endmodule
