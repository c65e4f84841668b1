// Formal harness of pc_rr_arb: one-hot grants to requesters and a bounded wait per requester.
module rr_arb_formal #(
    parameter int N = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance
);

  localparam int IW = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1);

  logic grant_valid;
  logic [N-1:0] grant;
  logic [IW-1:0] grant_index;

  pc_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // WAITS PER REQUESTER
  // A wait counts the grants that moved the priority while the request was held and lost.
  logic [N-1:0][WAIT_W-1:0] waits;

  always_ff @(posedge clk) begin
    for (int k = 0; k < N; k++) begin
      if (!rst_n || !request[k] || grant[k]) waits[k] <= '0;
      else if (advance && grant_valid) waits[k] <= waits[k] + WAIT_W'(1);
    end
  end

  // PROPERTIES
  logic [N-1:0] waits_bounded;

  always_comb begin
    for (int k = 0; k < N; k++) waits_bounded[k] = waits[k] <= WAIT_W'(N - 1);
  end

  a_one_hot :
  assert property (@(posedge clk) (grant & (grant - N'(1))) == '0);
  a_requested :
  assert property (@(posedge clk) (grant & ~request) == '0);
  a_valid :
  assert property (@(posedge clk) grant_valid == (grant != '0) && grant_valid == (request != '0));
  a_index :
  assert property (@(posedge clk) !grant_valid || grant[grant_index]);
  a_wait :
  assert property (@(posedge clk) !started || !rst_n || waits_bounded == '1);

endmodule
