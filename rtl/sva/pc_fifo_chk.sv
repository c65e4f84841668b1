// Handshake checks for pc_fifo.
module pc_fifo_chk #(
    parameter int DEPTH = 4,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty,
    input logic [CW-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_no_overflow : assert property (!(push && full && !pop));
  a_no_underflow : assert property (!(pop && empty));
  if ((2 ** CW) - 1 > DEPTH) begin : g_bound
    a_count_bound : assert property (count <= CW'(DEPTH));
  end
  a_count_step : assert property (count == $past(count) + CW'($past(push)) - CW'($past(pop)) || $past(clear) || !$past(rst_n));

endmodule

bind pc_fifo pc_fifo_chk #(
    .DEPTH(DEPTH)
) u_pc_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
