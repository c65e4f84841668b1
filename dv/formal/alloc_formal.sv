// Formal harness of pc_alloc with a few inputs, queues and outputs in use and the rest tied off.
module alloc_formal
  import pc_pkg::*;
#(
    parameter int INPUTS  = 3,
    parameter int QUEUES  = 3,
    parameter int OUTPUTS = 2
) (
    input logic clk,
    input logic rst_n,

    // QUEUE HEADS
    input logic [NPORT-1:0][NIQ-1:0] head_valid_in,
    input logic [NPORT-1:0][NIQ-1:0] head_eligible,
    input port_t [NPORT-1:0][NIQ-1:0] head_out,
    input route_t [NPORT-1:0][NIQ-1:0] head_route,
    input plen_t [NPORT-1:0][NIQ-1:0] head_len,
    input logic [NPORT-1:0] xfer_done,

    // OUTPUT STATE
    input logic [NPORT-1:0][NSAQ-1:0] cam_valid,
    input prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry,
    input logic [NPORT-1:0] cam_change,
    input logic [NPORT-1:0] free_valid,
    input oq_t [NPORT-1:0] free_q,
    input pkt_cells_t [NPORT-1:0] free_cells,
    input logic [NPORT-1:0] done,

    // PORT CONTROL
    input logic [NPORT-1:0] port_rst,
    input logic [NPORT-1:0] port_fence
);

  localparam int ALLOW_W = $clog2(OUT_NQ_ALLOW_CELLS + 1) + 1;
  localparam int PEND_W = 4;

  // DUT
  pc_cfg_if cfg ();
  pc_req_if req[NPORT] ();
  pc_room_if room[NPORT] ();
  pc_conn_if conn ();
  pc_err_if err ();

  logic [NPORT-1:0][NIQ-1:0] head_valid;
  logic [NPORT-1:0][NIQ-1:0] head_busy;
  logic [NPORT-1:0] input_grant_valid;
  logic [NPORT-1:0] input_grant_discard;
  iq_t [NPORT-1:0] input_grant_q;
  logic [NPORT-1:0] output_grant_valid;
  port_t [NPORT-1:0] output_grant_src;
  oq_t [NPORT-1:0] output_grant_oq;
  pkt_cells_t [NPORT-1:0] output_grant_cells;

  assign cfg.port_rst = port_rst;
  assign cfg.port_fence = port_fence;
  assign conn.done = done;

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    assign head_valid[p] = (p < INPUTS) ? head_valid_in[p] & NIQ'((1 << QUEUES) - 1) : '0;
    assign req[p].head_valid = head_valid[p];
    assign req[p].head_eligible = head_eligible[p];
    assign req[p].head_out = head_out[p];
    assign req[p].head_route = head_route[p];
    assign req[p].head_len = head_len[p];
    assign req[p].xfer_done = xfer_done[p];
    assign head_busy[p] = req[p].head_busy;
    assign input_grant_valid[p] = req[p].grant_valid;
    assign input_grant_discard[p] = req[p].grant_discard;
    assign input_grant_q[p] = req[p].grant_q;

    assign room[p].ready = 1'b1;
    assign room[p].cam_valid = cam_valid[p];
    assign room[p].cam_entry = cam_entry[p];
    assign room[p].cam_change = cam_change[p];
    assign room[p].free_valid = free_valid[p];
    assign room[p].free_q = free_q[p];
    assign room[p].free_cells = free_cells[p];
    assign output_grant_valid[p] = room[p].grant_valid;
    assign output_grant_src[p] = room[p].grant_src;
    assign output_grant_oq[p] = room[p].grant_q;
    assign output_grant_cells[p] = room[p].grant_cells;
  end

  pc_alloc u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (req),
      .room (room),
      .conn (conn),
      .err  (err)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // The unit registers rst_n, so the models below take the reset a cycle late, and rst_n is
  // held for two cycles until the unit's own reset flop has a known value.
  logic settled = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    settled <= started;
    unit_rst_n <= rst_n;
  end

  always_comb begin
    if (!settled) assume (!rst_n);
  end

  // SHADOW COUNTS
  logic [NPORT-1:0][NOQ-1:0][ALLOW_W-1:0] admitted;  // granted into a queue, not freed
  logic [NPORT-1:0][PEND_W-1:0] output_pending;  // granted, crossbar not done
  logic [NPORT-1:0][PEND_W-1:0] input_pending;  // granted, transfer not done

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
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
      end
      for (int i = 0; i < NPORT; i++) begin
        input_pending[i] <= input_pending[i]
            + PEND_W'(input_grant_valid[i] && !input_grant_discard[i]) - PEND_W'(xfer_done[i]);
      end
    end
  end

  // ENVIRONMENT
  // Heads, CAMs and port control are free. The queue and crossbar units only report the end of
  // what was granted, and a CAM changes only next to its change pulse or under a port reset.
  // A head stays until it is granted, unless it was not busy and had been shown ineligible for
  // two cycles, or its input was in reset in the cycle before.
  logic [NPORT-1:0][NSAQ-1:0] last_cam_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] last_cam_entry;
  logic [NPORT-1:0] last_cam_change;
  logic [NPORT-1:0] last_port_rst;
  logic [NPORT-1:0] last_port_fence;
  logic last_rst_n;
  logic [INPUTS-1:0][QUEUES-1:0] last_head_valid;
  logic [INPUTS-1:0][QUEUES-1:0] last_head_held;  // busy or eligible, so it must stay
  port_t [INPUTS-1:0][QUEUES-1:0] last_head_out;
  route_t [INPUTS-1:0][QUEUES-1:0] last_head_route;
  plen_t [INPUTS-1:0][QUEUES-1:0] last_head_len;
  logic [INPUTS-1:0][QUEUES-1:0] last_eligible;
  logic [INPUTS-1:0] last_grant;
  iq_t [INPUTS-1:0] last_grant_q;

  always_ff @(posedge clk) begin
    last_cam_valid  <= cam_valid;
    last_cam_entry  <= cam_entry;
    last_cam_change <= cam_change;
    last_port_rst   <= port_rst;
    last_port_fence <= port_fence;
    last_rst_n      <= unit_rst_n;
    for (int p = 0; p < INPUTS; p++) begin
      for (int q = 0; q < QUEUES; q++) begin
        last_head_valid[p][q] <= head_valid[p][q];
        last_head_held[p][q]  <= head_busy[p][q] || head_eligible[p][q] || last_eligible[p][q];
        last_head_out[p][q]   <= head_out[p][q];
        last_head_route[p][q] <= head_route[p][q];
        last_head_len[p][q]   <= head_len[p][q];
        last_eligible[p][q]   <= head_eligible[p][q];
      end
      last_grant[p]   <= input_grant_valid[p];
      last_grant_q[p] <= input_grant_q[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      for (int q = 0; q < NIQ; q++) begin
        assume (head_out[p][q] < port_t'(OUTPUTS));
        assume (head_len[p][q] != '0 && head_len[p][q] <= plen_t'(MAX_PLEN));
      end
      if (p >= OUTPUTS) assume (!free_valid[p] && !done[p] && !cam_change[p]);
      if (p >= INPUTS) assume (!xfer_done[p]);
      if (unit_rst_n) begin
        assume (!xfer_done[p] || input_pending[p] != '0);
        assume (!done[p] || output_pending[p] != '0);
        assume (!free_valid[p] || (free_q[p] < oq_t'(NOQ)
                                   && ALLOW_W'(free_cells[p]) <= admitted[p][free_q[p]]));
      end
      if (started && (cam_valid[p] != last_cam_valid[p] || cam_entry[p] != last_cam_entry[p])) begin
        assume (cam_change[p] || last_cam_change[p] || last_port_rst[p]);
      end
    end
    for (int p = 0; p < INPUTS; p++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (started && unit_rst_n && last_rst_n && !last_port_rst[p]
            && last_head_valid[p][q] && last_head_held[p][q]
            && !(last_grant[p] && last_grant_q[p] == iq_t'(q))) begin
          assume (head_valid[p][q] && head_out[p][q] == last_head_out[p][q]
                  && head_route[p][q] == last_head_route[p][q]
                  && head_len[p][q] == last_head_len[p][q]);
        end
      end
    end
  end

  // REFERENCE LOOKUP OF THE GRANTED ROUTE
  // A grant is looked up in the CAM as it stood in the cycle before the grant.
  logic [NPORT-1:0][NOQ-1:0] fit_queue;  // queues that hold a longest match

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      port_t src;
      route_t route;
      logic [NSAQ-1:0] match;
      turns_t longest;
      src = output_grant_src[o];
      route = head_route[src][input_grant_q[src]];
      longest = '0;
      for (int k = 0; k < NSAQ; k++) begin
        match[k] = last_cam_valid[o][k] && last_cam_entry[o][k].len != '0 &&
            (route & prefix_mask(last_cam_entry[o][k].len)) == last_cam_entry[o][k].prefix;
        if (match[k] && last_cam_entry[o][k].len > longest) longest = last_cam_entry[o][k].len;
      end
      fit_queue[o][0] = match == '0;
      for (int k = 0; k < NSAQ; k++) begin
        fit_queue[o][k+1] = match[k] && last_cam_entry[o][k].len == longest;
      end
    end
  end

  // PROPERTIES PER OUTPUT
  logic [NPORT-1:0] allowance_kept;
  logic [NPORT-1:0] output_pending_kept;
  logic [NPORT-1:0] input_pending_kept;
  logic [NPORT-1:0] grant_unblocked;
  logic [NPORT-1:0] grant_told;
  logic [NPORT-1:0] grant_head;
  logic [NPORT-1:0] grant_queue;
  logic [NPORT-1:0] one_per_input;
  logic [NPORT-1:0] discard_fenced;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      port_t src;
      iq_t   q;
      src = output_grant_src[o];
      q = input_grant_q[src];

      allowance_kept[o] = admitted[o][0] <= ALLOW_W'(OUT_NQ_ALLOW_CELLS);
      for (int k = 1; k < NOQ; k++) begin
        allowance_kept[o] &= admitted[o][k] <= ALLOW_W'(OUT_SAQ_ALLOW_CELLS);
      end
      output_pending_kept[o] = output_pending[o] <= PEND_W'(XBAR_PEND);

      grant_unblocked[o] = !output_grant_valid[o] || (!last_port_rst[o] && !last_port_fence[o]
          && !last_port_rst[src] && !last_port_fence[src]);
      grant_told[o] = !output_grant_valid[o] || (input_grant_valid[src] && !input_grant_discard[src]);
      grant_head[o] = !output_grant_valid[o] || (head_valid[src][q] && head_out[src][q] == port_t'(o)
          && output_grant_cells[o] == cells_of(head_len[src][q]));
      grant_queue[o] = !output_grant_valid[o]
          || (output_grant_oq[o] < oq_t'(NOQ) && fit_queue[o][output_grant_oq[o]]);
    end

    for (int i = 0; i < NPORT; i++) begin
      int grants;
      grants = 0;
      for (int o = 0; o < NPORT; o++) begin
        grants += int'(output_grant_valid[o] && output_grant_src[o] == port_t'(i));
      end
      one_per_input[i] = grants <= 1
          && (input_grant_valid[i] && !input_grant_discard[i]) == (grants == 1);
      discard_fenced[i] = !input_grant_discard[i] || (input_grant_valid[i]
          && head_valid[i][input_grant_q[i]] && last_port_fence[head_out[i][input_grant_q[i]]]);
      input_pending_kept[i] = input_pending[i] <= PEND_W'(XFER_PEND);
    end
  end

  // SHADOWS MATCH THE DESIGN COUNTS
  // These make the count properties inductive. The design counts the grants shown, and its
  // limits also hold with the grant it holds for the next cycle and the pick in flight. The
  // held lookup is a data flop, so it is one-hot only while a grant is held.
  logic [NPORT-1:0] counts_match;
  logic [NPORT-1:0] held_within;

  for (genvar p = 0; p < NPORT; p++) begin : g_match
    logic admitted_match;
    logic committed_within;
    logic held;
    logic [NOQ-1:0] held_queue;
    logic [ALLOW_W-1:0] held_cells;

    logic returning;
    logic [NOQ-1:0] return_queue;
    logic [ALLOW_W-1:0] return_cells;

    assign held = u_alloc.g_output[p].u_output.grant_held;
    assign held_queue = u_alloc.g_output[p].u_output.grant_queue;
    assign held_cells = ALLOW_W'(u_alloc.g_output[p].u_output.grant_cells);
    assign returning = u_alloc.g_output[p].u_output.giveback;
    assign return_queue = u_alloc.g_output[p].u_output.giveback_queue;
    assign return_cells = ALLOW_W'(u_alloc.g_output[p].u_output.giveback_cells);

    // The headroom leaves out the held grant and the cells of a withdrawn grant on their way
    // back.
    always_comb begin
      admitted_match   = 1'b1;
      committed_within = 1'b1;
      for (int q = 0; q < NOQ; q++) begin
        admitted_match &= admitted[p][q] + ((returning && return_queue[q]) ? return_cells : '0)
            + ALLOW_W'(u_alloc.g_output[p].u_output.headroom[q])
            == ALLOW_W'((q == 0) ? OUT_NQ_ALLOW_CELLS : OUT_SAQ_ALLOW_CELLS);
        committed_within &= admitted[p][q] + ((held && held_queue[q]) ? held_cells : '0)
            + ((returning && return_queue[q]) ? return_cells : '0)
            <= ALLOW_W'((q == 0) ? OUT_NQ_ALLOW_CELLS : OUT_SAQ_ALLOW_CELLS);
      end
    end

    logic held_by_output;

    always_comb begin
      held_by_output = 1'b0;
      for (int o = 0; o < NPORT; o++) begin
        held_by_output |= u_alloc.output_held[o] && u_alloc.output_src_onehot[o][p];
      end
    end

    assign counts_match[p] = admitted_match
        && u_alloc.input_held[p] == held_by_output
        && output_pending[p] == PEND_W'(u_alloc.g_output[p].u_output.pending)
        && input_pending[p] == PEND_W'(u_alloc.g_input[p].u_input.outstanding);
    assign held_within[p] = committed_within && (!held || $countones(
        held_queue
    ) <= 1) && (!returning || $countones(
        return_queue
    ) <= 1) && output_pending[p] + PEND_W'(held) <= PEND_W'(XBAR_PEND) &&
        input_pending[p] + PEND_W'(u_alloc.g_input[p].u_input.grant_held) +
        PEND_W'(u_alloc.g_input[p].u_input.pick_valid) <= PEND_W'(XFER_PEND);
  end

  // The picked and granted queues are data flops, one-hot whenever they are in use.
  logic [NPORT-1:0] onehot_kept;

  for (genvar p = 0; p < NPORT; p++) begin : g_onehot
    logic [NIQ-1:0] pick;
    logic [NIQ-1:0] grant;

    assign pick = u_alloc.g_input[p].u_input.pick_onehot;
    assign grant = u_alloc.g_input[p].u_input.grant_onehot;
    assign onehot_kept[p] = (!u_alloc.g_input[p].u_input.pick_valid || (pick & (pick - 1)) == '0)
        && (!u_alloc.g_input[p].u_input.grant_held || (grant & (grant - 1)) == '0);
  end

  a_onehot :
  assert property (@(posedge clk) !started || !unit_rst_n || onehot_kept == '1);
  a_counts_match :
  assert property (@(posedge clk) !started || !unit_rst_n || counts_match == '1);
  a_held_within :
  assert property (@(posedge clk) !started || !unit_rst_n || held_within == '1);
  a_allowance :
  assert property (@(posedge clk) !started || !unit_rst_n || allowance_kept == '1);
  a_output_pending :
  assert property (@(posedge clk) !started || !unit_rst_n || output_pending_kept == '1);
  a_input_pending :
  assert property (@(posedge clk) !started || !unit_rst_n || input_pending_kept == '1);
  a_one_per_input :
  assert property (@(posedge clk) !started || !unit_rst_n || one_per_input == '1);
  a_unblocked :
  assert property (@(posedge clk) !started || !unit_rst_n || grant_unblocked == '1);
  a_told :
  assert property (@(posedge clk) !started || !unit_rst_n || grant_told == '1);
  a_head :
  assert property (@(posedge clk) !started || !unit_rst_n || grant_head == '1);
  a_queue :
  assert property (@(posedge clk) !started || !unit_rst_n || grant_queue == '1);
  a_discard :
  assert property (@(posedge clk) !started || !unit_rst_n || discard_fenced == '1);

endmodule
