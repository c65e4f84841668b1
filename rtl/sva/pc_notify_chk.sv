// Hold, arbitration and broadcast checks for pc_notify.
module pc_notify_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] request,
    input logic [NPORT-1:0] taken,
    input logic [NPORT-1:0] hold_valid,
    input logic [NPORT-1:0] ready,
    input logic bcast_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // ARBITRATION
  a_one_winner :
  assert property ($onehot0(taken));
  a_winner_asked :
  assert property ((taken & ~request) == '0);
  a_no_idle_winner :
  assert property (request != '0 |-> taken != '0);
  a_broadcast :
  assert property (rst_n && taken != '0 |=> bcast_valid);

  // HOLDS
  for (genvar o = 0; o < NPORT; o++) begin : g_out
    a_ready_when_empty :
    assert property ($past(rst_n) |-> ready[o] == !hold_valid[o]);
    a_hold_kept :
    assert property (rst_n && hold_valid[o] && !taken[o] |=> hold_valid[o]);
  end

endmodule

bind pc_notify pc_notify_chk u_pc_notify_chk (
    .clk        (clk),
    .rst_n      (rst_n_q),
    .request    (request),
    .taken      (taken),
    .hold_valid (hold_valid),
    .ready      (ready),
    .bcast_valid(bcast_valid)
);
