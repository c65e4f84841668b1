// Formal harness of pc_xbar with models of the granting allocator and the sending inputs.
module xbar_formal
  import pc_pkg::*;
#(
    parameter int INPUTS  = 2,
    parameter int OUTPUTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NPORT-1:0] port_rst,
    input logic [NPORT-1:0] grant_valid,
    input port_t [NPORT-1:0] grant_src,
    input oq_t [NPORT-1:0] grant_oq,
    input logic [NPORT-1:0] send,  // the input offers its next beat
    input logic [NPORT-1:0] last  // that beat ends the packet
);

  localparam int PEND = XBAR_PEND;
  localparam int COUNT_W = $clog2(PEND + 1);
  localparam int TAG_W = 3;  // packet number per input
  localparam int BEAT_W = 2;  // beat number, packets of up to four beats

  // DUT
  pc_cfg_if cfg ();
  pc_conn_if conn ();
  pc_beat_if beat_in[NPORT] ();
  pc_beat_if beat_out[NPORT] ();
  pc_err_if err ();

  logic [NPORT-1:0] in_valid;
  logic [NPORT-1:0] in_ready;
  logic [NPORT-1:0] in_sop;
  logic [NPORT-1:0] in_eop;
  port_t [NPORT-1:0] in_port;
  logic [NPORT-1:0][ROW_W-1:0] in_data;
  logic [NPORT-1:0] out_valid;
  logic [NPORT-1:0] out_sop;
  logic [NPORT-1:0] out_eop;
  logic [NPORT-1:0] out_bad;
  port_t [NPORT-1:0] out_port;
  oq_t [NPORT-1:0] out_oq;
  logic [NPORT-1:0][ROW_W-1:0] out_data;

  assign cfg.port_rst = port_rst;
  assign cfg.port_fence = '0;
  assign conn.grant_valid = grant_valid;
  assign conn.grant_src = grant_src;
  assign conn.grant_oq = grant_oq;

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    assign beat_in[p].valid = in_valid[p];
    assign beat_in[p].data = in_data[p];
    assign beat_in[p].wmask = 2'b11;
    assign beat_in[p].sop = in_sop[p];
    assign beat_in[p].eop = in_eop[p];
    assign beat_in[p].bad = 1'b0;
    assign beat_in[p].crc = '0;
    assign beat_in[p].port = in_port[p];
    assign beat_in[p].oq = '0;
    assign in_ready[p] = beat_in[p].ready;

    assign out_valid[p] = beat_out[p].valid;
    assign out_sop[p] = beat_out[p].sop;
    assign out_eop[p] = beat_out[p].eop;
    assign out_bad[p] = beat_out[p].bad;
    assign out_port[p] = beat_out[p].port;
    assign out_oq[p] = beat_out[p].oq;
    assign out_data[p] = beat_out[p].data;
    assign beat_out[p].ready = 1'b1;
  end

  pc_xbar u_xbar (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .conn    (conn),
      .beat_in (beat_in),
      .beat_out(beat_out),
      .err     (err)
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

  // INPUT MODELS
  // Each input sends its granted packets in grant order. A port reset drops every granted packet
  // that has not started, and the running one is finished. The allocator decides on the port
  // state of the cycle before and the crossbar takes its grants a cycle after the input, so a
  // grant may come from an input in reset now or in the cycle before, which has dropped it.
  logic [NPORT-1:0] reset_last;
  logic [NPORT-1:0] reset_before;  // two cycles ago

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      reset_last   <= '0;
      reset_before <= '0;
    end else begin
      reset_last   <= port_rst;
      reset_before <= reset_last;
    end
  end

  port_t [NPORT-1:0][PEND-1:0] queue_out;
  logic [NPORT-1:0][PEND-1:0][TAG_W-1:0] queue_tag;
  logic [NPORT-1:0][COUNT_W-1:0] queue_count;
  logic [NPORT-1:0][TAG_W-1:0] next_tag;
  logic [NPORT-1:0][BEAT_W-1:0] sent;  // beats of the head packet already taken
  logic [NPORT-1:0] granted;
  port_t [NPORT-1:0] granted_out;

  always_comb begin
    for (int i = 0; i < NPORT; i++) begin
      granted[i] = 1'b0;
      granted_out[i] = '0;
      for (int o = 0; o < NPORT; o++) begin
        if (grant_valid[o] && grant_src[o] == port_t'(i)) begin
          granted[i] = 1'b1;
          granted_out[i] = port_t'(o);
        end
      end
      in_valid[i] = send[i] && queue_count[i] != '0;
      in_port[i]  = queue_out[i][0];
      in_sop[i]   = sent[i] == '0;
      in_eop[i]   = last[i];
      in_data[i]  = ROW_W'({sent[i], queue_tag[i][0], port_t'(i)});
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NPORT; i++) begin
      logic [COUNT_W-1:0] count;
      count = queue_count[i];
      if (!unit_rst_n) begin
        count = '0;
        next_tag[i] <= '0;
        sent[i] <= '0;
      end else begin
        if (in_valid[i] && in_ready[i]) begin
          if (in_eop[i]) begin
            for (int k = 0; k < PEND - 1; k++) begin
              queue_out[i][k] <= queue_out[i][k+1];
              queue_tag[i][k] <= queue_tag[i][k+1];
            end
            count = count - COUNT_W'(1);
            sent[i] <= '0;
          end else begin
            sent[i] <= sent[i] + BEAT_W'(1);
          end
        end
        if (port_rst[i]) begin
          if (sent[i] == '0 || count == '0 || (in_valid[i] && in_ready[i] && in_eop[i])) count = '0;
          else count = COUNT_W'(1);
        end
        if (granted[i] && !port_rst[i] && !reset_last[i]) begin
          queue_out[i][count] <= granted_out[i];
          queue_tag[i][count] <= next_tag[i];
          next_tag[i] <= next_tag[i] + TAG_W'(1);
          count = count + COUNT_W'(1);
        end
      end
      queue_count[i] <= count;
    end
  end

  // GRANTS SEEN BY EACH OUTPUT
  // Per output, the grants in order with their source, packet number and whether the source was
  // reset before the packet started. A running packet is always the oldest grant of its output.
  port_t [NPORT-1:0][PEND-1:0] open_src;
  logic [NPORT-1:0][PEND-1:0][TAG_W-1:0] open_tag;
  logic [NPORT-1:0][PEND-1:0] open_reset;
  logic [NPORT-1:0][PEND-1:0] dropped;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      for (int k = 0; k < PEND; k++) begin
        port_t src;
        logic  running;
        src = open_src[o][k];
        running = k == 0 && queue_count[src] != '0 && sent[src] != '0
            && queue_out[src][0] == port_t'(o) && !open_reset[o][k];
        dropped[o][k] = open_reset[o][k] || (port_rst[src] && !running);
      end
    end
  end
  logic [NPORT-1:0][COUNT_W-1:0] open_count;
  logic [NPORT-1:0][BEAT_W-1:0] expected_beat;  // beat number of the next beat out
  logic [NPORT-1:0] in_packet;
  port_t [NPORT-1:0] packet_src;

  for (genvar o = 0; o < NPORT; o++) begin : g_open
    always_ff @(posedge clk) begin
      logic [COUNT_W-1:0] count;
      count = open_count[o];
      if (!unit_rst_n) begin
        count = '0;
        expected_beat[o] <= '0;
        in_packet[o] <= 1'b0;
      end else begin
        open_reset[o] <= dropped[o];
        if (out_valid[o]) begin
          in_packet[o] <= !out_eop[o];
          packet_src[o] <= out_port[o];
          expected_beat[o] <= out_eop[o] ? '0 : expected_beat[o] + BEAT_W'(1);
        end
        if (out_valid[o] && out_eop[o]) begin
          for (int k = 0; k < PEND - 1; k++) begin
            open_src[o][k]   <= open_src[o][k+1];
            open_tag[o][k]   <= open_tag[o][k+1];
            open_reset[o][k] <= dropped[o][k+1];
          end
          count = count - COUNT_W'(1);
        end
        if (grant_valid[o]) begin
          open_src[o][count]   <= grant_src[o];
          open_tag[o][count]   <= next_tag[grant_src[o]];
          open_reset[o][count] <= port_rst[grant_src[o]] || reset_last[grant_src[o]];
          count = count + COUNT_W'(1);
        end
      end
      open_count[o] <= count;
    end
  end

  // GRANT RULES AND INPUT RULES
  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      int grants;
      if (o >= OUTPUTS) assume (!grant_valid[o]);
      if (grant_valid[o]) begin
        assume (grant_src[o] < port_t'(INPUTS) && !reset_before[grant_src[o]]);
        assume (open_count[o] < COUNT_W'(PEND));
      end
      grants = 0;
      for (int g = 0; g < NPORT; g++) grants += int'(grant_valid[g] && grant_src[g] == port_t'(o));
      assume (grants <= 1);
    end
    for (int i = 0; i < NPORT; i++) begin
      if (granted[i]) assume (queue_count[i] < COUNT_W'(XFER_PEND));
      assume (!last[i] || sent[i] != '0);
      assume (last[i] || sent[i] != '1);
      if (port_rst[i] && sent[i] == '0) assume (!send[i]);
    end
  end

  // PROPERTIES
  logic [NPORT-1:0] beat_granted;
  logic [NPORT-1:0] no_interleave;
  logic [NPORT-1:0] in_order;
  logic [NPORT-1:0] abort_after_reset;
  logic [NPORT-1:0] done_once;
  logic [NPORT-1:0] beat_owner;
  logic [NPORT-1:0] owner_ready;

  always_comb begin
    for (int o = 0; o < NPORT; o++) begin
      logic [BEAT_W+TAG_W+PORT_W-1:0] expected_data;
      expected_data = {expected_beat[o], open_tag[o][0], open_src[o][0]};
      beat_granted[o] = !out_valid[o] || open_count[o] != '0;
      no_interleave[o] = !out_valid[o] || (in_packet[o] ? (out_port[o] == packet_src[o]
          && !out_sop[o]) : out_sop[o]);
      in_order[o] = !out_valid[o] || out_bad[o] || (out_port[o] == open_src[o][0]
          && out_data[o][BEAT_W+TAG_W+PORT_W-1:0] == expected_data && out_sop[o] == (expected_beat[o] == '0));
      abort_after_reset[o] = !(out_valid[o] && out_bad[o]) || (open_reset[o][0]
          && expected_beat[o] == '0 && out_eop[o] && out_port[o] == open_src[o][0]);
      done_once[o] = conn.done[o] == (out_valid[o] && out_eop[o]);
    end
    // The crossbar moves to the next grant one cycle before its last beat shows at the output.
    for (int i = 0; i < NPORT; i++) begin
      port_t o;
      int head;
      logic owner;
      o = in_port[i];
      head = int'(out_valid[o] && out_eop[o]);
      owner = int'(open_count[o]) > head && open_src[o][head] == port_t'(i)
          && open_tag[o][head] == queue_tag[i][0] && !open_reset[o][head];
      beat_owner[i] = !(in_valid[i] && in_ready[i]) || owner;
      owner_ready[i] = !in_valid[i] || !owner || in_ready[i];
    end
  end

  a_beat_granted :
  assert property (@(posedge clk) !started || !unit_rst_n || beat_granted == '1);
  a_no_interleave :
  assert property (@(posedge clk) !started || !unit_rst_n || no_interleave == '1);
  a_in_order :
  assert property (@(posedge clk) !started || !unit_rst_n || in_order == '1);
  a_abort_after_reset :
  assert property (@(posedge clk) !started || !unit_rst_n || abort_after_reset == '1);
  a_done_once :
  assert property (@(posedge clk) !started || !unit_rst_n || done_once == '1);
  a_beat_owner :
  assert property (@(posedge clk) !started || !unit_rst_n || beat_owner == '1);
  a_owner_ready :
  assert property (@(posedge clk) !started || !unit_rst_n || owner_ready == '1);

endmodule
