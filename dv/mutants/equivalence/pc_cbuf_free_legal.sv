// The free list with the handshake rules of its cell buffer: a pop only while a cell is offered,
// a push only while the list has room.
module pc_cbuf_free_legal
  import pc_pkg::*;
#(
    parameter  int CELLS   = IN_CELLS,
    localparam int CELL_W  = $clog2(CELLS),
    localparam int COUNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,
    output logic ready,
    output logic rebuild_valid,
    output logic [CELL_W-1:0] rebuild_cell,
    input logic pop,
    output logic pop_cell_valid,
    output logic [CELL_W-1:0] pop_cell,
    input logic push,
    input logic [CELL_W-1:0] push_cell,
    output logic [COUNT_W-1:0] count,
    output logic [CELLS-1:0] owned,
    input logic [RESIDENCY_W-1:0] residency,
    output err_event_t err,
    output logic fault
);

  logic pop_legal;
  logic push_legal;

  assign pop_legal  = pop && pop_cell_valid;
  assign push_legal = push && (count < COUNT_W'(CELLS));

  pc_cbuf_free #(
      .CELLS(CELLS),
      .MACRO(1'b0)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready),
      .rebuild_valid (rebuild_valid),
      .rebuild_cell  (rebuild_cell),
      .pop           (pop_legal),
      .pop_cell_valid(pop_cell_valid),
      .pop_cell      (pop_cell),
      .push          (push_legal),
      .push_cell     (push_cell),
      .count         (count),
      .owned         (owned),
      .residency     (residency),
      .err           (err),
      .fault         (fault)
  );

endmodule
