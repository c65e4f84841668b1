// The round-robin arbiter at every size the switch instantiates, side by side.
module pc_rr_arb_sizes (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        advance,
    input  logic [11:0] request,
    output logic [ 3:0] grant_valid,
    output logic [28:0] grant,
    output logic [11:0] grant_index
);

  pc_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request[3:0]),
      .advance    (advance),
      .grant_valid(grant_valid[0]),
      .grant      (grant[3:0]),
      .grant_index(grant_index[1:0])
  );

  pc_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request[4:0]),
      .advance    (advance),
      .grant_valid(grant_valid[1]),
      .grant      (grant[8:4]),
      .grant_index(grant_index[4:2])
  );

  pc_rr_arb #(
      .N(8)
  ) u_arb8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request[7:0]),
      .advance    (advance),
      .grant_valid(grant_valid[2]),
      .grant      (grant[16:9]),
      .grant_index(grant_index[7:5])
  );

  pc_rr_arb #(
      .N(12)
  ) u_arb12 (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant_valid(grant_valid[3]),
      .grant      (grant[28:17]),
      .grant_index(grant_index[11:8])
  );

endmodule
