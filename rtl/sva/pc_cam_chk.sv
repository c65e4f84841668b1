// Entry, lookup and copy checks for pc_cam.
module pc_cam_chk
  import pc_pkg::*;
#(
    parameter  int N  = NSAQ,
    localparam int IW = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic set_valid,
    input logic [IW-1:0] set_index,
    input prefix_t set_prefix,
    input logic free_valid,
    input logic [IW-1:0] free_index,
    input route_t lookup_route,
    input logic [N-1:0] lookup_match,
    input logic lookup_hit,
    input logic [IW-1:0] lookup_index,
    input logic [N-1:0] entry_valid,
    input prefix_t [N-1:0] entry,
    input logic [N-1:0] entry_lost,
    input logic repair_valid,
    input logic [IW-1:0] repair_index,
    input logic lost_valid
);

  logic [N-1:0] match;
  logic duplicate;
  logic longer_match;
  logic malformed;

  always_comb begin
    duplicate = 1'b0;
    longer_match = 1'b0;
    malformed = 1'b0;
    for (int i = 0; i < N; i++) begin
      match[i] = entry_valid[i] && !entry_lost[i] && prefix_match(lookup_route, entry[i]);
      if (match[i] && entry[i].len > entry[lookup_index].len) longer_match = 1'b1;
      if (entry_valid[i] && !entry_lost[i] && (entry[i].len == '0
          || entry[i].len > turns_t'(NTURN)
          || (entry[i].prefix & ~prefix_mask(entry[i].len)) != '0)) begin
        malformed = 1'b1;
      end
      for (int j = i + 1; j < N; j++) begin
        if (entry_valid[i] && entry_valid[j] && !entry_lost[i] && !entry_lost[j]
            && entry[i] == entry[j]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // LOOKUP
  a_match :
  assert property (lookup_match == match);
  a_one_longest :
  assert property (!duplicate);
  a_hit :
  assert property (lookup_hit == (match != '0));
  a_hit_index :
  assert property (lookup_hit |-> match[lookup_index] && !longer_match);
  a_well_formed :
  assert property (!malformed);

  // WRITES
  a_set :
  assert property (rst_n && set_valid && !clear |=> entry_valid[$past(
      set_index
  )] && !entry_lost[$past(
      set_index
  )] && entry[$past(
      set_index
  )] == $past(
      set_prefix
  ));
  a_free :
  assert property (free_valid && !clear && !(set_valid && set_index == free_index)
      |=> !entry_valid[$past(
      free_index
  )]);
  a_clear :
  assert property (clear |=> entry_valid == '0);

  // COPIES
  a_lost_valid_only :
  assert property ((entry_lost & ~entry_valid) == '0);
  a_repair_valid_only :
  assert property (repair_valid |-> entry_valid[repair_index] && !entry_lost[repair_index]);
  a_lost_event :
  assert property (lost_valid |-> entry_lost != '0);
  a_repair_once :
  assert property (repair_valid && !clear |=> !(repair_valid && repair_index == $past(
      repair_index
  )));

endmodule

bind pc_cam pc_cam_chk #(
    .N(N)
) u_pc_cam_chk (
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
    .repair_valid(repair_valid),
    .repair_index(repair_index),
    .lost_valid  (lost_valid)
);
