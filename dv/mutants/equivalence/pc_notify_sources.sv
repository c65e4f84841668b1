// The notification merge with the request registers of the eight output queues in front of it.
module pc_notify_sources
  import pc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic    [NPORT-1:0] pick,
    input  logic    [NPORT-1:0] xon,
    input  prefix_t [NPORT-1:0] prefix,
    input  port_t   [NPORT-1:0] sender,
    output logic    [NPORT-1:0] request_valid,
    output logic                bcast_valid,
    output logic                bcast_xon,
    output prefix_t             bcast_prefix,
    output port_t               bcast_sender
);

  pc_cfg_if cfg ();
  pc_notify_if req[NPORT] ();
  pc_notify_if bcast ();

  // REQUEST REGISTERS
  // Each is cleared by the chip reset, set by a pick while empty and cleared by a take, as in
  // the output queues. The request fields are left free. The output queues register rst_n as
  // the merge does, so both leave reset in the same cycle. The proof asserts rst_n in its first
  // cycle only, before which the reset flops hold power-up values, so the request registers
  // are also cleared in that cycle.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  for (genvar o = 0; o < NPORT; o++) begin : g_source
    always_ff @(posedge clk) begin
      if (!rst_n || !rst_n_q) begin
        request_valid[o] <= 1'b0;
      end else if (pick[o] && !request_valid[o]) begin
        request_valid[o] <= 1'b1;
      end else if (req[o].ready) begin
        request_valid[o] <= 1'b0;
      end
    end

    assign req[o].valid  = request_valid[o];
    assign req[o].xon    = xon[o];
    assign req[o].prefix = prefix[o];
    assign req[o].sender = sender[o];
  end

  pc_notify u_notify (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (req),
      .bcast(bcast)
  );

  assign bcast_valid  = bcast.valid;
  assign bcast_xon    = bcast.xon;
  assign bcast_prefix = bcast.prefix;
  assign bcast_sender = bcast.sender;

endmodule
