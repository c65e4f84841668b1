// Round-robin arbiter whose priority moves past the last winner.
module pc_rr_arb #(
    parameter int N = 8,
    localparam int IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [N-1:0]  request,
    input  logic          advance,  // move priority past grant_index
    output logic          grant_valid,
    output logic [N-1:0]  grant,
    output logic [IW-1:0] grant_index
);

  logic [IW-1:0] priority_index;

  // FIRST REQUEST AT OR AFTER PRIORITY
  always_comb begin
    grant = '0;
    grant_index = '0;
    grant_valid = 1'b0;
    for (int step = 0; step < N; step++) begin
      logic [IW:0] candidate;
      candidate = {1'b0, priority_index} + (IW + 1)'(step);
      if (candidate >= (IW + 1)'(N)) candidate = candidate - (IW + 1)'(N);
      if (!grant_valid && request[candidate[IW-1:0]]) begin
        grant_valid = 1'b1;
        grant_index = candidate[IW-1:0];
      end
    end
    if (grant_valid) grant[grant_index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_index <= '0;
    end else if (advance && grant_valid) begin
      priority_index <= (grant_index == IW'(N - 1)) ? '0 : grant_index + IW'(1);
    end
  end

endmodule
