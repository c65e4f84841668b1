// Reports the queue, CAM, marker and grant events of one switch to the fabric reference model.
module pc_fabric_monitor
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    pc_obs_if obs[NPORT],
    pc_req_if req[NPORT],
    pc_room_if room[NPORT],
    pc_notify_if notify_req[NPORT],
    pc_notify_if notify_bcast,
    pc_cfg_if cfg,
    pc_err_if err[NPORT*5+2]
);

  // STATE CHANGES, reported as (port, side, entry, set, prefix, len, blocked, xoff, cells, lost, extra)
  import "DPI-C" context function void pc_mon_entry(
    input int port,
    input int side,
    input int entry,
    input int set,
    input int prefix,
    input int len,
    input int blocked,
    input int xoff,
    input int cells,
    input int lost,
    input int extra
  );

  // PREFIX CHANGE OF AN ENTRY THAT STAYS VALID, reported as (port, side, entry, prefix, len)
  import "DPI-C" context function void pc_mon_prefix(
    input int port,
    input int side,
    input int entry,
    input int prefix,
    input int len
  );

  // FLAG AND COUNT CHANGES, reported as (port, side, entry, kind, value)
  import "DPI-C" context function void pc_mon_flag(
    input int port,
    input int side,
    input int entry,
    input int kind,
    input int value
  );

  // PACKET EVENTS
  import "DPI-C" context function void pc_mon_commit(
    input int port,
    input int queue_index,
    input int route,
    input int fseq,
    input int len,
    input int cells_before
  );
  import "DPI-C" context function void pc_mon_refuse(input int port);
  import "DPI-C" context function void pc_mon_drop(
    input int port,
    input int side,
    input int queue_index,
    input int route,
    input int fseq
  );
  import "DPI-C" context function void pc_mon_grant(
    input int port,
    input int queue_index,
    input int discard,
    input int head_out,
    input int head_route,
    input int head_len,
    input int busy_cycles
  );
  import "DPI-C" context function void pc_mon_xfer(input int port);
  import "DPI-C" context function void pc_mon_audit_link(input int port);
  import "DPI-C" context function void pc_mon_room(
    input int port,
    input int freed,
    input int queue_index,
    input int src,
    input int cells
  );
  import "DPI-C" context function void pc_mon_notify(
    input int port,
    input int xon,
    input int prefix,
    input int len,
    input int sender
  );
  import "DPI-C" context function void pc_mon_cfg(
    input int iso_en,
    input int xoff_cells,
    input int xon_cells,
    input int out_xoff_cells,
    input int out_xon_cells,
    input int hol_timeout,
    input int refresh_cycles,
    input int port_rst,
    input int port_fence
  );

  localparam int SIDE_IN = 0;
  localparam int SIDE_OUT = 1;
  localparam int SIDE_OVF = 2;
  localparam int SIDE_ROOM = 3;  // output CAM as the allocator sees it
  localparam int FLAG_BLOCKED = 0;
  localparam int FLAG_XOFF = 1;
  localparam int FLAG_CELLS = 2;
  localparam int FLAG_LOST = 3;
  localparam int BCAST = -1;
  localparam int ERR_INQ = 3;  // event source of the input queues among the five of each port

  // INTERFACE COPIES
  // Interface arrays take constant indices only, so every field is copied into
  // a packed array that one process can walk in a fixed order.
  logic [NPORT-1:0] in_commit;
  iq_t [NPORT-1:0] in_commit_q;
  route_t [NPORT-1:0] in_commit_route;
  logic [NPORT-1:0][FSEQ_W-1:0] in_commit_fseq;
  plen_t [NPORT-1:0] in_commit_len;
  logic [NPORT-1:0] in_refuse;
  logic [NPORT-1:0] in_drop;
  iq_t [NPORT-1:0] in_drop_q;
  route_t [NPORT-1:0] in_drop_route;
  logic [NPORT-1:0][FSEQ_W-1:0] in_drop_fseq;
  logic [NPORT-1:0][NSAQ-1:0] in_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] in_prefix;
  logic [NPORT-1:0][NSAQ-1:0] in_blocked;
  logic [NPORT-1:0][NSAQ-1:0] in_xoff;
  logic [NPORT-1:0][NSAQ-1:0] in_lost;
  cell_cnt_t [NPORT-1:0][NIQ-1:0] in_q_cells;
  logic [NPORT-1:0] out_drop;
  oq_t [NPORT-1:0] out_drop_q;
  route_t [NPORT-1:0] out_drop_route;
  logic [NPORT-1:0][FSEQ_W-1:0] out_drop_fseq;
  logic [NPORT-1:0][NSAQ-1:0] out_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] out_prefix;
  logic [NPORT-1:0][NSAQ-1:0] out_blocked;
  logic [NPORT-1:0][NSAQ-1:0] out_xoff;
  logic [NPORT-1:0][NSAQ-1:0] out_lost;
  logic [NPORT-1:0][NOVF-1:0] ovf_valid;
  prefix_t [NPORT-1:0][NOVF-1:0] ovf_prefix;
  cell_cnt_t [NPORT-1:0][NOQ-1:0] out_q_cells;
  logic [NPORT-1:0] grant_valid;
  iq_t [NPORT-1:0] grant_q;
  logic [NPORT-1:0] grant_discard;
  logic [NPORT-1:0] xfer_done;
  logic [NPORT-1:0] audit_link;
  port_t [NPORT-1:0][NIQ-1:0] head_out;
  route_t [NPORT-1:0][NIQ-1:0] head_route;
  plen_t [NPORT-1:0][NIQ-1:0] head_len;
  logic [NPORT-1:0][NIQ-1:0] head_busy;
  logic [NPORT-1:0][NIQ-1:0][15:0] busy_run;  // cycles each request has been in the allocator
  logic [NPORT-1:0][NSAQ-1:0] room_valid;
  prefix_t [NPORT-1:0][NSAQ-1:0] room_entry;
  logic [NPORT-1:0] room_grant;
  oq_t [NPORT-1:0] room_grant_q;
  port_t [NPORT-1:0] room_grant_src;
  pkt_cells_t [NPORT-1:0] room_grant_cells;
  logic [NPORT-1:0] room_free;
  oq_t [NPORT-1:0] room_free_q;
  pkt_cells_t [NPORT-1:0] room_free_cells;
  logic [NPORT-1:0] nreq_fire;
  logic [NPORT-1:0] nreq_xon;
  prefix_t [NPORT-1:0] nreq_prefix;
  port_t [NPORT-1:0] nreq_sender;

  for (genvar p = 0; p < NPORT; p++) begin : g_copy
    assign in_commit[p] = obs[p].in_commit;
    assign in_commit_q[p] = obs[p].in_commit_q;
    assign in_commit_route[p] = obs[p].in_commit_route;
    assign in_commit_fseq[p] = obs[p].in_commit_fseq;
    assign in_commit_len[p] = obs[p].in_commit_len;
    assign in_refuse[p] = obs[p].in_refuse;
    assign in_drop[p] = obs[p].in_drop;
    assign in_drop_q[p] = obs[p].in_drop_q;
    assign in_drop_route[p] = obs[p].in_drop_route;
    assign in_drop_fseq[p] = obs[p].in_drop_fseq;
    assign in_valid[p] = obs[p].in_valid;
    assign in_prefix[p] = obs[p].in_prefix;
    assign in_blocked[p] = obs[p].in_blocked;
    assign in_xoff[p] = obs[p].in_xoff;
    assign in_lost[p] = obs[p].in_lost;
    assign in_q_cells[p] = obs[p].in_q_cells;
    assign out_drop[p] = obs[p].out_drop;
    assign out_drop_q[p] = obs[p].out_drop_q;
    assign out_drop_route[p] = obs[p].out_drop_route;
    assign out_drop_fseq[p] = obs[p].out_drop_fseq;
    assign out_valid[p] = obs[p].out_valid;
    assign out_prefix[p] = obs[p].out_prefix;
    assign out_blocked[p] = obs[p].out_blocked;
    assign out_xoff[p] = obs[p].out_xoff;
    assign out_lost[p] = obs[p].out_lost;
    assign ovf_valid[p] = obs[p].ovf_valid;
    assign ovf_prefix[p] = obs[p].ovf_prefix;
    assign out_q_cells[p] = obs[p].out_q_cells;
    assign grant_valid[p] = req[p].grant_valid;
    assign grant_q[p] = req[p].grant_q;
    assign grant_discard[p] = req[p].grant_discard;
    assign xfer_done[p] = req[p].xfer_done;
    assign audit_link[p] = err[p*5+ERR_INQ].ev.valid && err[p*5+ERR_INQ].ev.code == ERR_AUDIT_LINK;
    assign head_out[p] = req[p].head_out;
    assign head_route[p] = req[p].head_route;
    assign head_len[p] = req[p].head_len;
    assign head_busy[p] = req[p].head_busy;
    assign room_valid[p] = room[p].cam_valid;
    assign room_entry[p] = room[p].cam_entry;
    assign room_grant[p] = room[p].grant_valid;
    assign room_grant_q[p] = room[p].grant_q;
    assign room_grant_src[p] = room[p].grant_src;
    assign room_grant_cells[p] = room[p].grant_cells;
    assign room_free[p] = room[p].free_valid;
    assign room_free_q[p] = room[p].free_q;
    assign room_free_cells[p] = room[p].free_cells;
    assign nreq_fire[p] = notify_req[p].valid && notify_req[p].ready;
    assign nreq_xon[p] = notify_req[p].xon;
    assign nreq_prefix[p] = notify_req[p].prefix;
    assign nreq_sender[p] = notify_req[p].sender;
  end

  // PREVIOUS CYCLE
  logic live_q;
  logic [NPORT-1:0][NSAQ-1:0] in_valid_q;
  prefix_t [NPORT-1:0][NSAQ-1:0] in_prefix_q;
  logic [NPORT-1:0][NSAQ-1:0] in_blocked_q;
  logic [NPORT-1:0][NSAQ-1:0] in_xoff_q;
  logic [NPORT-1:0][NSAQ-1:0] in_lost_q;
  cell_cnt_t [NPORT-1:0][NIQ-1:0] in_q_cells_q;
  logic [NPORT-1:0][CELL_CNT_W+3:0] dq_sum_q;
  logic [NPORT-1:0][NSAQ-1:0] out_valid_q;
  prefix_t [NPORT-1:0][NSAQ-1:0] out_prefix_q;
  logic [NPORT-1:0][NSAQ-1:0] out_blocked_q;
  logic [NPORT-1:0][NSAQ-1:0] out_xoff_q;
  logic [NPORT-1:0][NSAQ-1:0] out_lost_q;
  cell_cnt_t [NPORT-1:0][NOQ-1:0] out_q_cells_q;
  logic [NPORT-1:0][NOVF-1:0] ovf_valid_q;
  logic [NPORT-1:0][NSAQ-1:0] room_valid_q;
  prefix_t [NPORT-1:0][NSAQ-1:0] room_entry_q;
  prefix_t [NPORT-1:0][NOVF-1:0] ovf_prefix_q;
  logic [127:0] cfg_word_q;

  function automatic int unsigned dq_sum(input cell_cnt_t [NIQ-1:0] cells);
    int unsigned sum = 0;
    for (int q = 0; q < NDQ; q++) sum += int'(cells[q]);
    return sum;
  endfunction

  // Entry events carry the flags and counts of the cycle that decided them, which
  // is the copy taken one cycle earlier. The lower DQ sum of the last two cycles
  // goes with an input allocation because the buffer space it uses is registered.
  always_ff @(posedge clk) begin
    int unsigned sum_now;
    logic [127:0] cfg_word;

    cfg_word = 128'({cfg.iso_en, cfg.port_rst, cfg.port_fence, cfg.xoff_cells, cfg.xon_cells, cfg.out_xoff_cells,
                     cfg.out_xon_cells, cfg.hol_timeout, cfg.refresh_cycles});
    if (rst_n && live_q) begin
      // ENTRIES FREED
      for (int p = 0; p < NPORT; p++) begin
        for (int k = 0; k < NSAQ; k++) begin
          if (in_valid_q[p][k] && !in_valid[p][k])
            pc_mon_entry(p, SIDE_IN, k, 0, int'(in_prefix_q[p][k].prefix), int'(in_prefix_q[p][k].len),
                         int'(in_blocked_q[p][k]), int'(in_xoff_q[p][k]), int'(in_q_cells_q[p][NDQ+k]),
                         int'(in_lost_q[p][k]), 0);
          if (out_valid_q[p][k] && !out_valid[p][k])
            pc_mon_entry(p, SIDE_OUT, k, 0, int'(out_prefix_q[p][k].prefix), int'(out_prefix_q[p][k].len),
                         int'(out_blocked_q[p][k]), int'(out_xoff_q[p][k]), int'(out_q_cells_q[p][1+k]),
                         int'(out_lost_q[p][k]), 0);
        end
        for (int k = 0; k < NSAQ; k++) begin
          if (room_valid_q[p][k] && !room_valid[p][k])
            pc_mon_entry(p, SIDE_ROOM, k, 0, int'(room_entry_q[p][k].prefix), int'(room_entry_q[p][k].len), 0, 0, 0,
                         0, 0);
        end
        for (int k = 0; k < NOVF; k++) begin
          if (ovf_valid_q[p][k] && (!ovf_valid[p][k] || ovf_prefix[p][k] != ovf_prefix_q[p][k]))
            pc_mon_entry(p, SIDE_OVF, k, 0, int'(ovf_prefix_q[p][k].prefix), int'(ovf_prefix_q[p][k].len), 0, 0,
                         0, 0, 0);
        end
      end

      // ENTRIES SET
      for (int p = 0; p < NPORT; p++) begin
        sum_now = dq_sum(in_q_cells_q[p]);  // start of the allocation cycle
        for (int k = 0; k < NSAQ; k++) begin
          if (in_valid[p][k] && !in_valid_q[p][k])
            pc_mon_entry(p, SIDE_IN, k, 1, int'(in_prefix[p][k].prefix), int'(in_prefix[p][k].len),
                         int'(in_blocked[p][k]), int'(in_xoff[p][k]), int'(in_q_cells[p][NDQ+k]),
                         int'(in_lost[p][k]), int'(sum_now < 32'(dq_sum_q[p]) ? sum_now : 32'(dq_sum_q[p])));
          if (out_valid[p][k] && !out_valid_q[p][k])
            pc_mon_entry(p, SIDE_OUT, k, 1, int'(out_prefix[p][k].prefix), int'(out_prefix[p][k].len),
                         int'(out_blocked[p][k]), int'(out_xoff[p][k]), int'(out_q_cells[p][1+k]),
                         int'(out_lost[p][k]), 0);
        end
        for (int k = 0; k < NSAQ; k++) begin
          if (room_valid[p][k] && !room_valid_q[p][k])
            pc_mon_entry(p, SIDE_ROOM, k, 1, int'(room_entry[p][k].prefix), int'(room_entry[p][k].len), 0, 0, 0, 0,
                         0);
        end
        for (int k = 0; k < NOVF; k++) begin
          if (ovf_valid[p][k] && (!ovf_valid_q[p][k] || ovf_prefix[p][k] != ovf_prefix_q[p][k]))
            pc_mon_entry(p, SIDE_OVF, k, 1, int'(ovf_prefix[p][k].prefix), int'(ovf_prefix[p][k].len), 0, 0, 0,
                         0, 0);
        end
      end

      // FLAGS, PREFIXES AND SAQ COUNTS
      // A freed entry is invalid for at least one cycle, so a prefix change of an entry that
      // stays valid means that both copies failed. The lost flag goes first so that the
      // Xoff clear it causes finds the entry lost.
      for (int p = 0; p < NPORT; p++) begin
        for (int k = 0; k < NSAQ; k++) begin
          if (in_valid[p][k] && in_valid_q[p][k]) begin
            if (in_prefix[p][k] != in_prefix_q[p][k])
              pc_mon_prefix(p, SIDE_IN, k, int'(in_prefix[p][k].prefix), int'(in_prefix[p][k].len));
            if (in_lost[p][k] != in_lost_q[p][k]) pc_mon_flag(p, SIDE_IN, k, FLAG_LOST, int'(in_lost[p][k]));
            if (in_blocked[p][k] != in_blocked_q[p][k])
              pc_mon_flag(p, SIDE_IN, k, FLAG_BLOCKED, int'(in_blocked[p][k]));
            if (in_xoff[p][k] != in_xoff_q[p][k]) pc_mon_flag(p, SIDE_IN, k, FLAG_XOFF, int'(in_xoff[p][k]));
          end
          if (out_valid[p][k] && out_valid_q[p][k]) begin
            if (out_prefix[p][k] != out_prefix_q[p][k])
              pc_mon_prefix(p, SIDE_OUT, k, int'(out_prefix[p][k].prefix), int'(out_prefix[p][k].len));
            if (out_lost[p][k] != out_lost_q[p][k]) pc_mon_flag(p, SIDE_OUT, k, FLAG_LOST, int'(out_lost[p][k]));
            if (out_blocked[p][k] != out_blocked_q[p][k])
              pc_mon_flag(p, SIDE_OUT, k, FLAG_BLOCKED, int'(out_blocked[p][k]));
            if (out_xoff[p][k] != out_xoff_q[p][k]) pc_mon_flag(p, SIDE_OUT, k, FLAG_XOFF, int'(out_xoff[p][k]));
          end
          if (room_valid[p][k] && room_valid_q[p][k] && room_entry[p][k] != room_entry_q[p][k])
            pc_mon_prefix(p, SIDE_ROOM, k, int'(room_entry[p][k].prefix), int'(room_entry[p][k].len));
          if (in_q_cells[p][NDQ+k] != in_q_cells_q[p][NDQ+k])
            pc_mon_flag(p, SIDE_IN, k, FLAG_CELLS, int'(in_q_cells[p][NDQ+k]));
          if (out_q_cells[p][1+k] != out_q_cells_q[p][1+k])
            pc_mon_flag(p, SIDE_OUT, k, FLAG_CELLS, int'(out_q_cells[p][1+k]));
        end
      end
    end

    if (rst_n) begin
      // CONFIGURATION
      if (!live_q || cfg_word != cfg_word_q)
        pc_mon_cfg(int'(cfg.iso_en), int'(cfg.xoff_cells), int'(cfg.xon_cells), int'(cfg.out_xoff_cells),
                   int'(cfg.out_xon_cells), int'(cfg.hol_timeout), int'(cfg.refresh_cycles), int'(cfg.port_rst),
                   int'(cfg.port_fence));

      // NOTIFICATIONS
      for (int p = 0; p < NPORT; p++)
        if (nreq_fire[p])
          pc_mon_notify(p, int'(nreq_xon[p]), int'(nreq_prefix[p].prefix), int'(nreq_prefix[p].len),
                        int'(nreq_sender[p]));
      if (notify_bcast.valid)
        pc_mon_notify(BCAST, int'(notify_bcast.xon), int'(notify_bcast.prefix.prefix),
                      int'(notify_bcast.prefix.len), int'(notify_bcast.sender));

      // PACKETS
      for (int p = 0; p < NPORT; p++) begin
        if (in_drop[p])
          pc_mon_drop(p, SIDE_IN, int'(in_drop_q[p]), int'(in_drop_route[p]), int'(in_drop_fseq[p]));
        if (out_drop[p])
          pc_mon_drop(p, SIDE_OUT, int'(out_drop_q[p]), int'(out_drop_route[p]), int'(out_drop_fseq[p]));
        if (in_refuse[p]) pc_mon_refuse(p);
        if (in_commit[p])
          pc_mon_commit(p, int'(in_commit_q[p]), int'(in_commit_route[p]), int'(in_commit_fseq[p]),
                        int'(in_commit_len[p]), int'(in_q_cells[p][in_commit_q[p]]));
      end
      // A failed chain check ends the read that its input is making. That read may report its
      // last beat in the cycle of the event, and a grant of that cycle comes behind it, so the
      // event goes first.
      for (int p = 0; p < NPORT; p++) if (audit_link[p]) pc_mon_audit_link(p);
      for (int p = 0; p < NPORT; p++)
        if (grant_valid[p])
          pc_mon_grant(p, int'(grant_q[p]), int'(grant_discard[p]), int'(head_out[p][grant_q[p]]),
                       int'(head_route[p][grant_q[p]]), int'(head_len[p][grant_q[p]]),
                       int'(busy_run[p][grant_q[p]]));
      for (int p = 0; p < NPORT; p++) if (xfer_done[p]) pc_mon_xfer(p);
      for (int p = 0; p < NPORT; p++) begin
        if (room_grant[p])
          pc_mon_room(p, 0, int'(room_grant_q[p]), int'(room_grant_src[p]), int'(room_grant_cells[p]));
        if (room_free[p]) pc_mon_room(p, 1, int'(room_free_q[p]), 0, int'(room_free_cells[p]));
      end
    end

    live_q <= rst_n;
    for (int p = 0; p < NPORT; p++) begin
      for (int q = 0; q < NIQ; q++) begin
        if (!rst_n || !head_busy[p][q]) busy_run[p][q] <= '0;
        else if (busy_run[p][q] != '1) busy_run[p][q] <= busy_run[p][q] + 16'(1);
      end
    end
    cfg_word_q <= cfg_word;
    in_valid_q <= in_valid;
    in_prefix_q <= in_prefix;
    in_blocked_q <= in_blocked;
    in_xoff_q <= in_xoff;
    in_lost_q <= in_lost;
    in_q_cells_q <= in_q_cells;
    for (int p = 0; p < NPORT; p++) dq_sum_q[p] <= (CELL_CNT_W + 4)'(dq_sum(in_q_cells_q[p]));
    out_valid_q <= out_valid;
    out_prefix_q <= out_prefix;
    out_blocked_q <= out_blocked;
    out_xoff_q <= out_xoff;
    out_lost_q <= out_lost;
    out_q_cells_q <= out_q_cells;
    ovf_valid_q <= ovf_valid;
    ovf_prefix_q <= ovf_prefix;
    room_valid_q <= room_valid;
    room_entry_q <= room_entry;
  end

endmodule

bind pc_switch pc_fabric_monitor u_fabric_monitor (
    .clk         (clk),
    .rst_n       (rst_n),
    .obs         (obs),
    .req         (req),
    .room        (room),
    .notify_req  (notify_req),
    .notify_bcast(notify_bcast),
    .cfg         (cfg),
    .err         (err)
);
