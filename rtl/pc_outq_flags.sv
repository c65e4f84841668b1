// Bad flag and route record of every packet in one output queue, in queue order.
module pc_outq_flags #(
    parameter  int DEPTH  = 16,
    parameter  int DATA_W = 1,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst,
    input  logic              push,       // header enqueued
    input  logic [DATA_W-1:0] push_data,
    input  logic              mark,       // trailer of the packet pushed last
    input  logic              mark_bad,
    input  logic              pop,        // head dequeued or purged
    output logic              head_bad,
    output logic [DATA_W-1:0] head_data,
    output logic [ CNT_W-1:0] count
);

  logic [DEPTH-1:0] bad;
  logic [DATA_W-1:0] data[DEPTH];
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] tail_ptr;
  logic [PTR_W-1:0] last_ptr;

  assign head_bad  = bad[head_ptr];
  assign head_data = data[head_ptr];
  assign last_ptr  = tail_ptr - PTR_W'(1);

  // POINTERS
  always_ff @(posedge clk) begin
    if (rst) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      count <= '0;
    end else begin
      if (push) tail_ptr <= tail_ptr + PTR_W'(1);
      if (pop) head_ptr <= head_ptr + PTR_W'(1);
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // FLAGS AND RECORDS
  always_ff @(posedge clk) begin
    if (push) bad[tail_ptr] <= 1'b0;
    if (push) data[tail_ptr] <= push_data;
    if (mark) bad[last_ptr] <= mark_bad;
  end

endmodule
