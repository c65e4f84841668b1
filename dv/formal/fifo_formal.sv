// Formal harness of pc_fifo: order, loss and duplication by one tracked entry, and an exact count.
module fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    input logic track  // follow the entry pushed in this cycle
);

  localparam int CW = $clog2(DEPTH + 1);

  logic full;
  logic empty;
  logic [WIDTH-1:0] pop_data;
  logic [CW-1:0] count;

  pc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // USER RULES
  always_comb begin
    if (rst_n && !clear) begin
      assume (!(push && full && !pop));
      assume (!(pop && empty));
    end
  end

  // SHADOW COUNT
  logic [CW-1:0] expected_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) expected_count <= '0;
    else expected_count <= expected_count + CW'(push) - CW'(pop);
  end

  // TRACKED ENTRY
  logic tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [CW-1:0] ahead;  // entries to leave before the tracked one

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop && ahead == '0) tracking <= 1'b0;
      else if (pop) ahead <= ahead - CW'(1);
    end else if (push && track) begin
      tracking <= 1'b1;
      tracked_data <= push_data;
      ahead <= count - CW'(pop);
    end
  end

  // PROPERTIES
  a_count :
  assert property (@(posedge clk) !started || !rst_n || count == expected_count);
  a_full :
  assert property (@(posedge clk) !started || !rst_n || full == (expected_count == CW'(DEPTH)));
  a_empty :
  assert property (@(posedge clk) !started || !rst_n || empty == (expected_count == '0));
  a_held :
  assert property (@(posedge clk) !started || !rst_n || !tracking || ahead < count);
  a_order :
  assert property (@(posedge clk)
      !started || !rst_n || !(tracking && pop && ahead == '0) || pop_data == tracked_data);

endmodule
