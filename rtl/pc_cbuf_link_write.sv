// Write port of a pc_cbuf link RAM, shared by the rebuild, its owner and the scrub.
module pc_cbuf_link_write
  import pc_pkg::*;
#(
    parameter int CELLS = IN_CELLS,
    localparam int CELL_W = $clog2(CELLS),
    localparam int CODE_W = CELL_W + pc_secded_pkg::check_bits(CELL_W)
) (
    input logic rebuild_valid,
    input logic [CELL_W-1:0] rebuild_cell,
    input logic owner_valid,
    input logic [CELL_W-1:0] owner_addr,
    input logic [CELL_W-1:0] owner_cell,  // link written by the owner
    input logic scrub_valid,
    input logic [CELL_W-1:0] scrub_addr,
    input logic [CODE_W-1:0] scrub_code,
    // Accesses that the scrub must yield to
    output logic taken,
    output logic [CELL_W-1:0] taken_addr,
    // RAM WRITE PORT
    output logic wr_en,
    output logic [CELL_W-1:0] wr_addr,
    output logic [CODE_W-1:0] wr_data
);

  logic [CELL_W-1:0] link_cell;
  logic [CODE_W-1:0] link_code;

  // A rebuilt entry holds the null codeword, the link to cell 0.
  assign link_cell = rebuild_valid ? '0 : owner_cell;

  pc_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .data(link_cell),
      .code(link_code)
  );

  assign taken = rebuild_valid || owner_valid;
  assign taken_addr = rebuild_valid ? rebuild_cell : owner_addr;

  assign wr_en = taken || scrub_valid;
  assign wr_addr = taken ? taken_addr : scrub_addr;
  assign wr_data = taken ? link_code : scrub_code;

endmodule
