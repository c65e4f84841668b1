// Round-robin arbiter whose priority moves past the last winner.
module pc_rr_arb #(
    parameter  int N  = 8,
    localparam int IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [ N-1:0] request,
    input  logic          advance,      // move priority past grant_index
    output logic          grant_valid,
    output logic [ N-1:0] grant,
    output logic [IW-1:0] grant_index
);

  // PRIORITY MASK
  // The requests after the last winner go first and the rest wrap around. The mask is kept in
  // flops rather than as an index, so no compare sits between the requests and the grant.
  logic [N-1:0] after_last;  // positions above the last winner, all ones after reset
  logic [N-1:0] masked;
  logic [N-1:0] below_masked;
  logic [N-1:0] below_request;

  assign masked = request & after_last;

  // Kogge-Stone prefix OR, one level per doubling of the span
  function automatic logic [N-1:0] ones_below(input logic [N-1:0] bits);
    logic [N-1:0] span;
    span = bits << 1;
    for (int shift = 1; shift < N; shift = shift * 2) span = span | (span << shift);
    return span;
  endfunction

  assign below_masked  = ones_below(masked);
  assign below_request = ones_below(request);

  // FIRST REQUEST AFTER THE LAST WINNER
  always_comb begin
    grant = (masked != '0) ? (masked & ~below_masked) : (request & ~below_request);
    grant_valid = request != '0;
    grant_index = '0;
    for (int k = 0; k < N; k++) if (grant[k]) grant_index |= IW'(k);
  end

  // A winner in the top position leaves an empty mask, which serves the lowest request next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last <= '1;
    end else if (advance && grant_valid) begin
      after_last <= ones_below(grant);
    end
  end

endmodule
