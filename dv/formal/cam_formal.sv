// Formal harness of pc_cam: the lookup returns the longest matching usable entry.
module cam_formal
  import pc_pkg::*;
#(
    parameter int N = NSAQ
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic set_valid,
    input logic [$clog2(N)-1:0] set_index,
    input prefix_t set_prefix,
    input logic free_valid,
    input logic [$clog2(N)-1:0] free_index,
    input route_t lookup_route
);

  localparam int IW = $clog2(N);

  logic lookup_hit;
  logic [IW-1:0] lookup_index;
  logic [N-1:0] entry_valid;
  prefix_t [N-1:0] entry;
  logic [N-1:0] entry_lost;
  logic [N-1:0] lookup_match;

  pc_cam #(
      .N(N)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .set_valid   (set_valid),
      .set_index   (set_index),
      .set_prefix  (set_prefix),
      .free_valid  (free_valid),
      .free_index  (free_index),
      .lookup_route(lookup_route),
      .lookup_match(lookup_match),
      .lookup_hit  (lookup_hit),
      .lookup_index(lookup_index),
      .entry_valid (entry_valid),
      .entry       (entry),
      .entry_lost  (entry_lost),
      .repair_valid(),
      .repair_index(),
      .lost_valid  (),
      .lost_index  ()
  );

  // REFERENCE LOOKUP
  // Any valid entry that is not lost and whose prefix covers the route matches, and none may be
  // longer than the one returned.
  logic [N-1:0] match;
  logic any_match;
  turns_t longest;

  always_comb begin
    longest = '0;
    for (int k = 0; k < N; k++) begin
      match[k] = entry_valid[k] && !entry_lost[k] && entry[k].len != '0 &&
          (lookup_route & prefix_mask(entry[k].len)) == entry[k].prefix;
      if (match[k] && entry[k].len > longest) longest = entry[k].len;
    end
    any_match = match != '0;
  end

  // PROPERTIES
  a_hit :
  assert property (@(posedge clk) lookup_hit == any_match);
  a_match :
  assert property (@(posedge clk) lookup_match == match);
  a_longest :
  assert property (@(posedge clk)
      !lookup_hit || (match[lookup_index] && entry[lookup_index].len == longest));

endmodule
