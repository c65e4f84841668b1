// Grant consistency, allowance and pending-count checks for pc_alloc.
module pc_alloc_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0][NIQ-1:0] head_valid,
    input logic [NPORT-1:0][NIQ-1:0] head_eligible,
    input port_t [NPORT-1:0][NIQ-1:0] head_out,
    input route_t [NPORT-1:0][NIQ-1:0] head_route,
    input plen_t [NPORT-1:0][NIQ-1:0] head_len,
    input logic [NPORT-1:0][NIQ-1:0] head_busy,
    input logic [NPORT-1:0] xfer_done,
    input logic [NPORT-1:0] input_grant_valid,
    input logic [NPORT-1:0] input_grant_discard,
    input iq_t [NPORT-1:0] input_grant_q,
    input logic [NPORT-1:0] output_held,
    input logic [NPORT-1:0][NPORT-1:0] output_src_onehot,
    input logic [NPORT-1:0] input_held,
    input logic [NPORT-1:0] output_grant_valid,
    input port_t [NPORT-1:0] output_grant_src,
    input oq_t [NPORT-1:0] output_grant_oq,
    input pkt_cells_t [NPORT-1:0] output_grant_cells,
    input logic [NPORT-1:0] free_valid,
    input oq_t [NPORT-1:0] free_q,
    input pkt_cells_t [NPORT-1:0] free_cells,
    input logic [NPORT-1:0] done,
    input logic [NPORT-1:0] port_blocked,
    input logic [NPORT-1:0] port_fence,
    input logic [NPORT-1:0] port_rst,
    input logic [NPORT-1:0][NSAQ-1:0] cam_valid,
    input prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry
);

  localparam int ALLOW_W = $clog2(OUT_NQ_ALLOW_CELLS + 1) + 1;
  localparam int PEND_W = $clog2(XFER_PEND + XBAR_PEND + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PORT STATE AND CAM OF THE CYCLE BEFORE
  // Grants are decided on the port state of the cycle before, and every grant is looked up in
  // the CAM as it stood then.
  logic [NPORT-1:0] blocked_last;
  logic [NPORT-1:0] fence_last;
  logic [NPORT-1:0][NSAQ-1:0] cam_valid_last;
  prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_last   <= '1;
      fence_last     <= '0;
      cam_valid_last <= '0;
    end else begin
      blocked_last   <= port_blocked;
      fence_last     <= port_fence;
      cam_valid_last <= cam_valid;
    end
    cam_entry_last <= cam_entry;
  end

  // SHADOW COUNTS
  // Kept one bit wider than the design so that an overrun shows as a value, not a wrap.
  logic [NPORT-1:0][NOQ-1:0][ALLOW_W-1:0] admitted;
  logic [NPORT-1:0][PEND_W-1:0] output_pending;
  logic [NPORT-1:0][PEND_W-1:0] input_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= '0;
      output_pending <= '0;
      input_pending <= '0;
    end else begin
      for (int o = 0; o < NPORT; o++) begin
        for (int q = 0; q < NOQ; q++) begin
          admitted[o][q] <= admitted[o][q]
              + ((output_grant_valid[o] && output_grant_oq[o] == oq_t'(q))
                 ? ALLOW_W'(output_grant_cells[o]) : '0)
              - ((free_valid[o] && free_q[o] == oq_t'(q)) ? ALLOW_W'(free_cells[o]) : '0);
        end
        output_pending[o] <= output_pending[o] + PEND_W'(output_grant_valid[o]) - PEND_W'(done[o]);
        input_pending[o] <= input_pending[o]
            + PEND_W'(input_grant_valid[o] && !input_grant_discard[o]) - PEND_W'(xfer_done[o]);
      end
    end
  end

  // INPUT COPY OF THE HELD GRANT
  for (genvar i = 0; i < NPORT; i++) begin : g_held
    logic held_by_output;

    always_comb begin
      held_by_output = 1'b0;
      for (int o = 0; o < NPORT; o++) held_by_output |= output_held[o] && output_src_onehot[o][i];
    end

    a_input_held :
    assert property (input_held[i] == held_by_output);
  end

  // PER OUTPUT
  for (genvar o = 0; o < NPORT; o++) begin : g_output
    logic [ALLOW_W-1:0] allowance;
    logic [ALLOW_W-1:0] after_grant;
    port_t src;
    iq_t q;

    assign src = output_grant_src[o];
    assign q = input_grant_q[src];
    assign allowance = (output_grant_oq[o] == '0) ? ALLOW_W'(OUT_NQ_ALLOW_CELLS)
                                                 : ALLOW_W'(OUT_SAQ_ALLOW_CELLS);
    assign after_grant = admitted[o][output_grant_oq[o]] + ALLOW_W'(output_grant_cells[o]);

    // Queues that hold a longest match of the granted route, queue 0 when nothing matches
    logic [NOQ-1:0] longest_queue;

    always_comb begin
      route_t route;
      logic [NSAQ-1:0] match;
      turns_t longest;
      route   = head_route[src][q];
      longest = '0;
      for (int k = 0; k < NSAQ; k++) begin
        match[k] = cam_valid_last[o][k] && cam_entry_last[o][k].len != '0 &&
            (route & prefix_mask(cam_entry_last[o][k].len)) == cam_entry_last[o][k].prefix;
        if (match[k] && cam_entry_last[o][k].len > longest) longest = cam_entry_last[o][k].len;
      end
      longest_queue[0] = match == '0;
      for (int k = 0; k < NSAQ; k++) begin
        longest_queue[k+1] = match[k] && cam_entry_last[o][k].len == longest;
      end
    end

    // A held grant fits even if it is shown
    a_held_allowance :
    assert property (output_held[o] |-> output_grant_oq[o] < oq_t'(NOQ)
                     && after_grant <= allowance);
    a_held_pending :
    assert property (output_held[o] |-> output_pending[o] < PEND_W'(XBAR_PEND));

    a_oq_range :
    assert property (output_grant_valid[o] |-> output_grant_oq[o] < oq_t'(NOQ));
    a_allowance :
    assert property (output_grant_valid[o] |-> after_grant <= allowance);
    a_free_covered :
    assert property (free_valid[o] |-> free_q[o] < oq_t'(NOQ)
                     && ALLOW_W'(free_cells[o]) <= admitted[o][free_q[o]]);
    a_pending_bound :
    assert property (output_pending[o] <= PEND_W'(XBAR_PEND));
    a_done_owed :
    assert property (done[o] |-> output_pending[o] != '0);
    a_longest_queue :
    assert property (output_grant_valid[o] |-> longest_queue[output_grant_oq[o]]);
    a_not_blocked :
    assert property (output_grant_valid[o] |-> !blocked_last[o] && !blocked_last[src]);
    a_input_told :
    assert property (output_grant_valid[o] |-> input_grant_valid[src]);
    a_head_granted :
    assert property (output_grant_valid[o] |-> head_valid[src][q] && head_out[src][q] == port_t'(o)
                     && output_grant_cells[o] == cells_of(
        head_len[src][q]
    ));
  end

  // PER INPUT
  for (genvar i = 0; i < NPORT; i++) begin : g_input
    logic [NPORT-1:0] from_here;

    always_comb begin
      for (int o = 0; o < NPORT; o++) begin
        from_here[o] = output_grant_valid[o] && output_grant_src[o] == port_t'(i);
      end
    end

    a_one_output :
    assert property ($countones(from_here) <= 1);
    a_output_told :
    assert property (input_grant_valid[i] && !input_grant_discard[i] |-> from_here != '0);
    a_discard_unseen :
    assert property (input_grant_discard[i] |-> input_grant_valid[i] && from_here == '0);
    a_discard_fenced :
    assert property (input_grant_discard[i] |-> head_valid[i][input_grant_q[i]]
                     && fence_last[head_out[i][input_grant_q[i]]]);
    a_pending_bound :
    assert property (input_pending[i] <= PEND_W'(XFER_PEND));
    a_done_owed :
    assert property (xfer_done[i] |-> input_pending[i] != '0);
  end

  // BUSY HEADS
  // Every grant or discard finds its head busy in its own cycle and the cycle before. The queue
  // unit's side of the rule is checked too: a head is replaced without a grant only when it was
  // not busy and had been shown ineligible for two cycles. A head that is hidden for a while is
  // not taken as dropped, and a port reset flushes the input at once.
  for (genvar i = 0; i < NPORT; i++) begin : g_busy
    for (genvar q = 0; q < NIQ; q++) begin : g_queue
      logic   granted_here;
      logic   head_left;  // another head is shown than last cycle
      logic   last_shown;  // shown last cycle, not granted, and the input not in reset
      logic   last_droppable;  // not busy last cycle, and ineligible then and the cycle before
      logic   eligible_before;
      port_t  last_out;
      route_t last_route;
      plen_t  last_len;

      assign granted_here = input_grant_valid[i] && input_grant_q[i] == iq_t'(q);

      always_ff @(posedge clk) begin
        last_shown <= rst_n && head_valid[i][q] && !granted_here && !port_rst[i];
        last_droppable <= !head_busy[i][q] && !head_eligible[i][q] && !eligible_before;
        eligible_before <= head_eligible[i][q];
        last_out <= head_out[i][q];
        last_route <= head_route[i][q];
        last_len <= head_len[i][q];
      end

      assign head_left = head_valid[i][q] && (head_out[i][q] != last_out
          || head_route[i][q] != last_route || head_len[i][q] != last_len);

      a_busy_at_grant :
      assert property (granted_here |-> head_busy[i][q] && $past(head_busy[i][q]));
      a_drop_rule :
      assert property (last_shown && !port_rst[i] && head_left |-> last_droppable);
    end
  end

endmodule

bind pc_alloc pc_alloc_chk u_pc_alloc_chk (
    .clk                (clk),
    .rst_n              (rst_n_q),
    .head_valid         (head_valid),
    .head_eligible      (head_eligible),
    .head_out           (head_out),
    .head_route         (head_route),
    .head_len           (head_len),
    .head_busy          (head_busy),
    .xfer_done          (xfer_done),
    .input_grant_valid  (input_grant_valid),
    .input_grant_discard(input_grant_discard),
    .input_grant_q      (input_grant_q),
    .output_held        (output_held),
    .output_src_onehot  (output_src_onehot),
    .input_held         (input_held),
    .output_grant_valid (output_grant_valid),
    .output_grant_src   (output_grant_src),
    .output_grant_oq    (output_grant_oq),
    .output_grant_cells (output_grant_cells),
    .free_valid         (free_valid),
    .free_q             (free_q),
    .free_cells         (free_cells),
    .done               (conn.done),
    .port_blocked       (port_blocked),
    .port_fence         (cfg.port_fence),
    .port_rst           (cfg.port_rst),
    .cam_valid          (cam_valid),
    .cam_entry          (cam_entry)
);
