// Separable input-first allocator of the input queues onto the output queues.
module pc_alloc
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pc_cfg_if.unit cfg,
    pc_req_if.alloc req[NPORT],
    pc_room_if.alloc room[NPORT],
    pc_conn_if.alloc conn,
    pc_err_if.src err
);

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // FLAT VIEW OF THE INTERFACES
  logic [NPORT-1:0][NIQ-1:0] head_valid;
  logic [NPORT-1:0][NIQ-1:0] head_eligible;
  port_t [NPORT-1:0][NIQ-1:0] head_out;
  route_t [NPORT-1:0][NIQ-1:0] head_route;
  plen_t [NPORT-1:0][NIQ-1:0] head_len;
  logic [NPORT-1:0][NIQ-1:0] head_busy;
  logic [NPORT-1:0] xfer_done;
  logic [NPORT-1:0] input_grant_valid;
  logic [NPORT-1:0] input_grant_discard;
  iq_t [NPORT-1:0] input_grant_q;

  logic [NPORT-1:0] output_ready;
  logic [NPORT-1:0][NSAQ-1:0] cam_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] cam_entry;
  logic [NPORT-1:0] cam_change;
  logic [NPORT-1:0] free_valid;
  oq_t [NPORT-1:0] free_q;
  pkt_cells_t [NPORT-1:0] free_cells;
  logic [NPORT-1:0] output_grant_valid;
  port_t [NPORT-1:0] output_grant_src;
  oq_t [NPORT-1:0] output_grant_oq;
  pkt_cells_t [NPORT-1:0] output_grant_cells;

  for (genvar p = 0; p < NPORT; p++) begin : g_flat
    assign head_valid[p] = req[p].head_valid;
    assign head_eligible[p] = req[p].head_eligible;
    assign head_out[p] = req[p].head_out;
    assign head_route[p] = req[p].head_route;
    assign head_len[p] = req[p].head_len;
    assign xfer_done[p] = req[p].xfer_done;
    assign req[p].head_busy = head_busy[p];
    assign req[p].grant_valid = input_grant_valid[p];
    assign req[p].grant_discard = input_grant_discard[p];
    assign req[p].grant_q = input_grant_q[p];

    assign output_ready[p] = room[p].ready;
    assign cam_valid[p] = room[p].cam_valid;
    assign cam_entry[p] = room[p].cam_entry;
    assign cam_change[p] = room[p].cam_change;
    assign free_valid[p] = room[p].free_valid;
    assign free_q[p] = room[p].free_q;
    assign free_cells[p] = room[p].free_cells;
    assign room[p].grant_valid = output_grant_valid[p];
    assign room[p].grant_q = output_grant_oq[p];
    assign room[p].grant_src = output_grant_src[p];
    assign room[p].grant_cells = output_grant_cells[p];
  end

  // CROSSBAR GRANTS
  // The crossbar takes each grant a cycle after the queues, from registers, so the late grant
  // decision ends at this unit. The input's header beat leaves a cycle after its grant at the
  // earliest, so only the first beat of an idle output waits.
  logic  [NPORT-1:0] conn_valid;
  port_t [NPORT-1:0] conn_src;
  oq_t   [NPORT-1:0] conn_oq;

  always_ff @(posedge clk) begin
    if (!rst_n_q) conn_valid <= '0;
    else conn_valid <= output_grant_valid;
  end

  always_ff @(posedge clk) begin
    conn_src <= output_grant_src;
    conn_oq  <= output_grant_oq;
  end

  assign conn.grant_valid = conn_valid;
  assign conn.grant_src = conn_src;
  assign conn.grant_oq = conn_oq;

  // The allocator raises no error events of its own.
  assign err.ev = '0;

  // LONGEST-MATCH ORDER OF EACH CAM
  // Entry k wins over entry j when both match and k is longer, or as long and lower.
  logic [NPORT-1:0][NSAQ-1:0][NSAQ-1:0] cam_order;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      for (int k = 0; k < NSAQ; k++) begin
        for (int j = 0; j < NSAQ; j++) begin
          cam_order[o][k][j] = cam_entry[o][k].len > cam_entry[o][j].len
              || (cam_entry[o][k].len == cam_entry[o][j].len && k < j);
        end
      end
    end
  end

  // PORT STATE
  // A fence, a port reset, a CAM change or a buffer that is not ready reaches the grant a
  // cycle late, from flops, so no grant output depends on an input of this cycle. The units
  // behind those signals apply a change a cycle after they show it, and a grant made in
  // between stands (see the output queues and the crossbar).
  logic [NPORT-1:0] port_blocked;
  logic [NPORT-1:0] output_blocked;
  logic [NPORT-1:0] output_full;
  logic [NPORT-1:0] output_stale;
  logic [NPORT-1:0] output_giveback;
  logic [NPORT-1:0] output_refusing;
  logic [NPORT-1:0] port_blocked_last;
  logic [NPORT-1:0] port_fenced_last;
  logic [NPORT-1:0] output_blocked_last;

  assign port_blocked = cfg.port_fence | cfg.port_rst;
  assign output_blocked = port_blocked | ~output_ready;
  assign output_refusing = output_stale & ~port_fenced_last;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      port_blocked_last   <= '1;
      port_fenced_last    <= '0;
      output_blocked_last <= '1;
    end else begin
      port_blocked_last   <= port_blocked;
      port_fenced_last    <= cfg.port_fence;
      output_blocked_last <= output_blocked;
    end
  end

  // INPUT STAGE
  logic [NPORT-1:0] request_valid;
  logic [NPORT-1:0][NPORT-1:0] request_out;  // [input], one-hot output
  route_t [NPORT-1:0] request_route;
  plen_t [NPORT-1:0] request_len;
  logic [NPORT-1:0][NPORT-1:0] no_room;  // [output][input]
  logic [NPORT-1:0] output_held;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NPORT-1:0][NPORT-1:0] output_src_onehot;  // [output][input], read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NPORT-1:0][NPORT-1:0] output_pick_onehot;  // [output][input]
  logic [NPORT-1:0] input_held;
  logic [NPORT-1:0] refused_room;
  logic [NPORT-1:0] room_changed;

  // Each input keeps its own copy of the held grant, formed from the output arbiters' winners,
  // so the grant to the input queues starts at a flop instead of an OR of the outputs.
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      input_held <= '0;
    end else begin
      for (int i = 0; i < NPORT; i++) begin
        logic picked;
        picked = 1'b0;
        for (int o = 0; o < NPORT; o++) picked |= output_pick_onehot[o][i];
        input_held[i] <= picked;
      end
    end
  end

  for (genvar i = 0; i < NPORT; i++) begin : g_input
    always_comb begin
      refused_room[i] = 1'b0;
      for (int o = 0; o < NPORT; o++) refused_room[i] |= no_room[o][i];
    end

    pc_alloc_input u_input (
        .clk               (clk),
        .rst_n             (rst_n_q),
        .head_valid        (head_valid[i]),
        .head_eligible     (head_eligible[i]),
        .head_out          (head_out[i]),
        .head_route        (head_route[i]),
        .head_len          (head_len[i]),
        .head_busy         (head_busy[i]),
        .xfer_done         (xfer_done[i]),
        .input_blocked     (port_blocked[i]),
        .input_blocked_last(port_blocked_last[i]),
        .output_closed     (output_blocked_last | output_full),
        .output_blocked    (output_blocked),
        .output_fenced     (port_fenced_last),
        .output_refusing   (output_refusing),
        .room_changed      (room_changed),
        .request_valid     (request_valid[i]),
        .request_out       (request_out[i]),
        .request_route     (request_route[i]),
        .request_len       (request_len[i]),
        .refused_room      (refused_room[i]),
        .grant_held        (input_held[i]),
        .grant_valid       (input_grant_valid[i]),
        .grant_discard     (input_grant_discard[i]),
        .grant_q           (input_grant_q[i])
    );
  end

  // OUTPUT STAGE

  for (genvar o = 0; o < NPORT; o++) begin : g_output
    // The cells of a withdrawn grant return a cycle later, so both cycles count as a change.
    assign room_changed[o] = free_valid[o] || cam_change[o] || output_giveback[o]
        || (output_held[o] && !output_grant_valid[o]);

    pc_alloc_output #(
        .PORT(o)
    ) u_output (
        .clk              (clk),
        .rst_n            (rst_n_q),
        .request_valid    (request_valid),
        .request_out      (request_out),
        .request_route    (request_route),
        .request_len      (request_len),
        .no_room          (no_room[o]),
        .blocked          (output_blocked[o]),
        .port_blocked_last(port_blocked_last),
        .cam_valid        (cam_valid[o]),
        .cam_entry        (cam_entry[o]),
        .cam_order        (cam_order[o]),
        .cam_change       (cam_change[o]),
        .free_valid       (free_valid[o]),
        .free_q           (free_q[o]),
        .free_cells       (free_cells[o]),
        .done             (conn.done[o]),
        .full             (output_full[o]),
        .stale            (output_stale[o]),
        .giveback         (output_giveback[o]),
        .pick_onehot      (output_pick_onehot[o]),
        .grant_held       (output_held[o]),
        .grant_valid      (output_grant_valid[o]),
        .grant_src_onehot (output_src_onehot[o]),
        .grant_src        (output_grant_src[o]),
        .grant_oq         (output_grant_oq[o]),
        .grant_cells      (output_grant_cells[o])
    );
  end

endmodule
