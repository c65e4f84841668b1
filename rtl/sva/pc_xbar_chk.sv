// Packet framing, grant order and FIFO bound checks for pc_xbar.
module pc_xbar_chk
  import pc_pkg::*;
#(
    localparam int COUNT_W = $clog2(XBAR_PEND + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] grant_valid,
    input port_t [NPORT-1:0] grant_src,
    input logic [NPORT-1:0] done,
    input logic [NPORT-1:0] in_valid,
    input logic [NPORT-1:0] in_ready,
    input port_t [NPORT-1:0] in_port,
    input logic [NPORT-1:0] out_valid,
    input logic [NPORT-1:0] out_sop,
    input logic [NPORT-1:0] out_eop,
    input port_t [NPORT-1:0] out_port,
    input logic [NPORT-1:0] pop,
    input logic [NPORT-1:0][COUNT_W-1:0] slot_count,
    input logic [NPORT-1:0] connected,
    input logic [NPORT-1:0] head_abort,
    input port_t [NPORT-1:0] head_src,
    input logic [NPORT-1:0][NPORT-1:0] head_ready,
    input port_t [NPORT-1:0] order_head
);

  localparam int OPEN_W = COUNT_W + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  // SHADOW STATE PER OUTPUT
  logic [NPORT-1:0] in_packet;
  port_t [NPORT-1:0] packet_src;
  logic [NPORT-1:0][OPEN_W-1:0] open_grants;  // grants whose eop has not left
  port_t [NPORT-1:0][XBAR_PEND:0] grant_order;  // their sources, oldest first

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= '0;
      open_grants <= '0;
    end else begin
      for (int o = 0; o < NPORT; o++) begin
        if (out_valid[o]) begin
          in_packet[o]  <= !out_eop[o];
          packet_src[o] <= out_port[o];
        end
        open_grants[o] <= open_grants[o] + OPEN_W'(grant_valid[o])
            - OPEN_W'(out_valid[o] && out_eop[o]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < NPORT; o++) begin
      int tail;
      tail = int'(open_grants[o]);
      if (out_valid[o] && out_eop[o]) begin
        for (int k = 0; k < XBAR_PEND; k++) grant_order[o][k] <= grant_order[o][k+1];
        tail = tail - 1;
      end
      if (grant_valid[o] && tail >= 0 && tail <= XBAR_PEND) grant_order[o][tail] <= grant_src[o];
    end
  end

  for (genvar o = 0; o < NPORT; o++) begin : g_output
    logic [NPORT-1:0] feeding;

    for (genvar i = 0; i < NPORT; i++) begin : g_input
      a_head_ready :
      assert property (head_ready[o][i] == (connected[o] && !head_abort[o]
                                            && head_src[o] == port_t'(i)));
    end

    always_comb begin
      for (int i = 0; i < NPORT; i++) begin
        feeding[i] = in_valid[i] && in_ready[i] && in_port[i] == port_t'(o);
      end
    end

    a_fifo_bound :
    assert property (slot_count[o] <= COUNT_W'(XBAR_PEND));
    a_fifo_no_overflow :
    assert property (grant_valid[o] |-> slot_count[o] < COUNT_W'(XBAR_PEND) || pop[o]);
    a_fifo_no_underflow :
    assert property (pop[o] |-> slot_count[o] != '0);
    a_open_bound :
    assert property (open_grants[o] <= OPEN_W'(XBAR_PEND));
    a_beat_granted :
    assert property (out_valid[o] |-> open_grants[o] != '0);
    a_grant_order :
    assert property (out_valid[o] |-> out_port[o] == grant_order[o][0]);
    a_eop_granted :
    assert property (out_valid[o] && out_eop[o] |-> open_grants[o] != '0);
    a_done_is_eop :
    assert property (done[o] == (out_valid[o] && out_eop[o]));
    a_one_feeder :
    assert property ($countones(feeding) <= 1);
    a_sop_first :
    assert property (out_valid[o] && !in_packet[o] |-> out_sop[o]);
    a_no_interleave :
    assert property (out_valid[o] && in_packet[o] |-> out_port[o] == packet_src[o] && !out_sop[o]);
  end

  // PER INPUT
  for (genvar i = 0; i < NPORT; i++) begin : g_input
    a_ready_port :
    assert property (in_valid[i] && in_ready[i] |-> in_port[i] == order_head[i]);
    a_beat_arrives :
    assert property (rst_n && in_valid[i] && in_ready[i] |=> out_valid[$past(
        in_port[i]
    )] && out_port[$past(
        in_port[i]
    )] == port_t'(i));
  end

endmodule

bind pc_xbar pc_xbar_chk u_pc_xbar_chk (
    .clk        (clk),
    .rst_n      (rst_n_q),
    .grant_valid(conn.grant_valid),
    .grant_src  (conn.grant_src),
    .done       (conn.done),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_port    (in_port),
    .out_valid  (out_valid),
    .out_sop    (out_sop),
    .out_eop    (out_eop),
    .out_port   (out_port),
    .pop        (pop),
    .slot_count (slot_count),
    .connected  (connected),
    .head_abort (head_abort),
    .head_src   (head_src),
    .head_ready (head_ready_q),
    .order_head (order_head)
);
