// Output stage of the allocator: admission against the queue allowance and the input pick.
module pc_alloc_output
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // REQUESTS FROM EVERY INPUT
    input logic [NPORT-1:0] request_valid,
    input port_t [NPORT-1:0] request_out,
    input oq_t [NPORT-1:0] request_oq,
    input pkt_cells_t [NPORT-1:0] request_cells,
    output logic [NPORT-1:0] no_room,

    // OUTPUT STATE
    input logic blocked,  // fenced, in reset or not ready
    input logic free_valid,
    input oq_t free_q,
    input pkt_cells_t free_cells,
    input logic done,  // a granted packet left the crossbar
    output logic full,

    // GRANT
    output logic grant_valid,
    output port_t grant_src,
    output oq_t grant_oq,
    output pkt_cells_t grant_cells
);

  localparam int ALLOW_W = $clog2(OUT_NQ_ALLOW_CELLS + 1);
  localparam int PEND_W = $clog2(XBAR_PEND + 1);

  logic [NOQ-1:0][ALLOW_W-1:0] admitted;  // granted into the queue, not yet freed
  logic [PEND_W-1:0] pending;  // granted, eop not yet through the crossbar

  // HEADROOM PER QUEUE
  logic [NOQ-1:0][ALLOW_W-1:0] headroom;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      headroom[q] = (q == 0) ? ALLOW_W'(OUT_NQ_ALLOW_CELLS) - admitted[q]
                             : ALLOW_W'(OUT_SAQ_ALLOW_CELLS) - admitted[q];
    end
  end

  assign full = pending == PEND_W'(XBAR_PEND);

  // CANDIDATES
  // The count seen here already holds every earlier grant, and one admission per cycle keeps it
  // exact. A free in this cycle is only taken into account from the next one.
  logic [NPORT-1:0] aimed;
  logic [NPORT-1:0] fits;
  logic [NPORT-1:0] candidate;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      aimed[i] = request_valid[i] && request_out[i] == port_t'(PORT) && !blocked;
      fits[i]  = 1'b0;
      for (int q = 0; q < NOQ; q++) begin
        fits[i] |= request_oq[i] == oq_t'(q) && ALLOW_W'(request_cells[i]) <= headroom[q];
      end
      candidate[i] = aimed[i] && fits[i] && !full;
      no_room[i]   = aimed[i] && !fits[i];
    end
  end

  // INPUT ARBITER
  logic [NPORT-1:0] winner_onehot;
  port_t winner;

  pc_rr_arb #(
      .N(NPORT)
  ) u_input_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidate),
      .advance    (1'b1),
      .grant_valid(grant_valid),
      .grant      (winner_onehot),
      .grant_index(winner)
  );

  always_comb begin
    grant_oq = '0;
    grant_cells = '0;
    for (int i = 0; i < NPORT; i++) begin
      grant_oq |= winner_onehot[i] ? request_oq[i] : '0;
      grant_cells |= winner_onehot[i] ? request_cells[i] : '0;
    end
  end

  assign grant_src = winner;

  // COUNTS
  // The grant adds its cells through the winner mask directly, which keeps the decode of the
  // granted queue off the path behind the arbiter.
  logic [NOQ-1:0][ALLOW_W-1:0] added;
  logic [NOQ-1:0][ALLOW_W-1:0] after_free;

  always_comb begin
    for (int q = 0; q < NOQ; q++) begin
      added[q] = '0;
      for (int i = 0; i < NPORT; i++) begin
        if (winner_onehot[i] && request_oq[i] == oq_t'(q)) added[q] |= ALLOW_W'(request_cells[i]);
      end
      after_free[q] = admitted[q];
      if (free_valid && free_q == oq_t'(q)) after_free[q] = admitted[q] - ALLOW_W'(free_cells);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= '0;
      admitted <= '0;
    end else begin
      pending <= pending + PEND_W'(grant_valid) - PEND_W'(done);
      for (int q = 0; q < NOQ; q++) admitted[q] <= after_free[q] + added[q];
    end
  end

endmodule
