// Longest-prefix-match CAM of route prefixes, with a parity bit per entry.
module pc_cam #(
    parameter  int N  = pc_pkg::NSAQ,
    localparam int IW = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic set_valid,
    input logic [IW-1:0] set_index,
    input pc_pkg::prefix_t set_prefix,
    input logic free_valid,
    input logic [IW-1:0] free_index,
    input pc_pkg::route_t lookup_route,
    output logic lookup_hit,
    output logic [IW-1:0] lookup_index,
    output logic [N-1:0] entry_valid,
    output pc_pkg::prefix_t [N-1:0] entry,
    output logic [N-1:0] parity_error
);

  import pc_pkg::*;

  logic [N-1:0] valid_q;
  prefix_t [N-1:0] entry_q;
  logic [N-1:0] parity_q;
  logic [N-1:0] match;

  // ENTRY STATE
  // A set and a free of the same entry in one cycle leave it valid with the new prefix.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      if (free_valid) valid_q[free_index] <= 1'b0;
      if (set_valid) valid_q[set_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid) begin
      entry_q[set_index]  <= set_prefix;
      parity_q[set_index] <= ^set_prefix;
    end
  end

  // LOOKUP
  always_comb begin
    lookup_hit   = 1'b0;
    lookup_index = '0;
    for (int k = 0; k < N; k++) begin
      match[k] = valid_q[k] && prefix_match(lookup_route, entry_q[k]);
      if (match[k] && (!lookup_hit || entry_q[k].len > entry_q[lookup_index].len)) begin
        lookup_hit   = 1'b1;
        lookup_index = IW'(k);
      end
    end
  end

  // PARITY
  always_comb begin
    for (int k = 0; k < N; k++) begin
      parity_error[k] = valid_q[k] && ((^entry_q[k]) != parity_q[k]);
    end
  end

  assign entry_valid = valid_q;
  assign entry = entry_q;

endmodule
