// Round-robin merge of the outputs' internal Xoff and Xon requests onto one broadcast.
module pc_notify
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_notify_if.arb req[NPORT],
    pc_notify_if.bcast bcast
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // REQUEST HOLD
  // Each output hands its request over on a registered ready. A request that loses the
  // arbitration waits in a one-entry hold, which covers the full rate of one output, because
  // an output raises its next request two cycles after a take at the earliest.
  logic [NPORT-1:0] arrive;
  logic [NPORT-1:0] hold_valid;
  logic [NPORT-1:0] hold_xon;
  prefix_t [NPORT-1:0] hold_prefix;
  port_t [NPORT-1:0] hold_sender;
  logic [NPORT-1:0] ready;
  logic [NPORT-1:0] request;
  logic [NPORT-1:0] request_xon;
  prefix_t [NPORT-1:0] request_prefix;
  port_t [NPORT-1:0] request_sender;
  logic [NPORT-1:0] taken;

  for (genvar o = 0; o < NPORT; o++) begin : g_req
    assign arrive[o] = req[o].valid && ready[o];
    assign request[o] = hold_valid[o] || arrive[o];
    assign request_xon[o] = hold_valid[o] ? hold_xon[o] : req[o].xon;
    assign request_prefix[o] = hold_valid[o] ? hold_prefix[o] : req[o].prefix;
    assign request_sender[o] = hold_valid[o] ? hold_sender[o] : req[o].sender;
    assign req[o].ready = ready[o];

    always_ff @(posedge clk) begin
      if (!rst_n_q) begin
        hold_valid[o] <= 1'b0;
        ready[o] <= 1'b0;
      end else begin
        hold_valid[o] <= request[o] && !taken[o];
        ready[o] <= !(request[o] && !taken[o]);
      end
    end

    always_ff @(posedge clk) begin
      if (arrive[o]) begin
        hold_xon[o] <= req[o].xon;
        hold_prefix[o] <= req[o].prefix;
        hold_sender[o] <= req[o].sender;
      end
    end
  end

  // ARBITER
  // Ports in reset are not masked here. A queue unit in reset raises no request, and the Xon
  // events sent while a port is being reset must still reach every input.
  logic winner_valid;

  // The one-hot grant selects, so the index is left open
  /* verilator lint_off PINCONNECTEMPTY */
  pc_rr_arb #(
      .N(NPORT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n_q),
      .request    (request),
      .advance    (1'b1),
      .grant_valid(winner_valid),
      .grant      (taken),
      .grant_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BROADCAST
  // The one-hot grant selects with AND-OR, so no index is encoded and decoded behind the late
  // request valids.
  logic bcast_valid;
  logic bcast_xon;
  prefix_t bcast_prefix;
  port_t bcast_sender;
  logic win_xon;
  prefix_t win_prefix;
  port_t win_sender;

  always_comb begin
    win_xon = 1'b0;
    win_prefix = '0;
    win_sender = '0;
    for (int o = 0; o < NPORT; o++) begin
      win_xon = win_xon | (taken[o] & request_xon[o]);
      win_prefix = win_prefix | ({$bits(prefix_t) {taken[o]}} & request_prefix[o]);
      win_sender = win_sender | ({$bits(port_t) {taken[o]}} & request_sender[o]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      bcast_valid <= 1'b0;
    end else begin
      bcast_valid <= winner_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (winner_valid) begin
      bcast_xon <= win_xon;
      bcast_prefix <= win_prefix;
      bcast_sender <= win_sender;
    end
  end

  assign bcast.valid = bcast_valid;
  assign bcast.xon = bcast_xon;
  assign bcast.prefix = bcast_prefix;
  assign bcast.sender = bcast_sender;

endmodule
