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

  // PRIORITY MASK
  // Requests at or above the priority index go first, the rest wrap around. Both halves take
  // the lowest request through a prefix OR, so the depth grows with log2(N) only.
  logic [N-1:0] at_or_above;
  logic [N-1:0] masked;
  logic [N-1:0] below_masked;
  logic [N-1:0] below_request;

  always_comb begin
    for (int k = 0; k < N; k++) at_or_above[k] = IW'(k) >= priority_index;
  end

  assign masked = request & at_or_above;

  // Kogge-Stone prefix OR, one level per doubling of the span
  function automatic logic [N-1:0] ones_below(input logic [N-1:0] bits);
    logic [N-1:0] span;
    span = bits << 1;
    for (int shift = 1; shift < N; shift = shift * 2) span = span | (span << shift);
    return span;
  endfunction

  assign below_masked = ones_below(masked);
  assign below_request = ones_below(request);

  // FIRST REQUEST AT OR AFTER PRIORITY
  always_comb begin
    grant = (masked != '0) ? (masked & ~below_masked) : (request & ~below_request);
    grant_valid = request != '0;
    grant_index = '0;
    for (int k = 0; k < N; k++) if (grant[k]) grant_index |= IW'(k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_index <= '0;
    end else if (advance && grant_valid) begin
      priority_index <= (grant_index == IW'(N - 1)) ? '0 : grant_index + IW'(1);
    end
  end

endmodule
