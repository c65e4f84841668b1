// Synchronous first-word-fall-through FIFO in flops.
module pc_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,
    output logic [   CW-1:0] count
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [AW-1:0] write_ptr;
  logic [AW-1:0] read_ptr;

  function automatic logic [AW-1:0] next_ptr(input logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  assign full = (count == CW'(DEPTH));
  assign empty = (count == '0);
  // Select by compare, so a depth that is not a power of two never reads past the array
  always_comb begin
    pop_data = mem[0];
    for (int k = 1; k < DEPTH; k++) begin
      if (read_ptr == AW'(k)) pop_data = mem[k];
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) mem[write_ptr] <= push_data;
  end

endmodule
