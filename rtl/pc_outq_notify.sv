// Internal Xoff and Xon requests of the isolation queues of one output.
module pc_outq_notify
  import pc_pkg::*;
#(
    parameter  int PORT = 0,
    localparam int IW   = $clog2(NSAQ)
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst,
    input cell_cnt_t out_xoff_cells,
    input cell_cnt_t out_xon_cells,

    // QUEUE STATE
    input logic [NSAQ-1:0] cam_valid,
    input prefix_t [NSAQ-1:0] cam_entry,
    input cell_cnt_t [NSAQ-1:0] saq_cells,  // granted and not yet freed
    input logic grant_valid,
    input oq_t grant_q,
    input port_t grant_src,
    output logic [NSAQ-1:0] busy,  // an XON is owed or a request is out

    // REQUEST
    output logic req_valid,
    input logic req_ready,
    output logic req_xon,
    output prefix_t req_prefix,
    output port_t req_sender
);

  // Sent state survives a port reset, because every XOFF that went out must be followed by
  // its XON and the CAM entry that named the prefix is gone by then.
  logic [NSAQ-1:0] xoff_sent;
  prefix_t [NSAQ-1:0] sent_prefix;
  port_t [NSAQ-1:0] last_sender;
  logic [IW-1:0] req_index;
  logic [NSAQ-1:0] want_xoff;
  logic [NSAQ-1:0] want_xon;
  logic [NSAQ-1:0] want;
  logic pick_valid;
  logic [NSAQ-1:0] pick_onehot;
  logic [IW-1:0] pick_index;
  logic pick;

  // WANTED EVENTS
  // A prefix of ten turns can't be extended by this switch's turn, so it sends no XOFF.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      want_xoff[k] = cam_valid[k] && !port_rst && !xoff_sent[k]
          && (saq_cells[k] >= out_xoff_cells) && (cam_entry[k].len < turns_t'(NTURN));
      want_xon[k] = xoff_sent[k] && (port_rst || !cam_valid[k] || (saq_cells[k] <= out_xon_cells));
    end
  end

  assign want = (want_xoff | want_xon) & ~({NSAQ{req_valid}} & (NSAQ'(1) << req_index));
  assign pick = !req_valid && pick_valid;

  pc_rr_arb #(
      .N(NSAQ)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want),
      .advance    (pick),
      .grant_valid(pick_valid),
      .grant      (pick_onehot),
      .grant_index(pick_index)
  );

  // REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (pick) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      req_index <= pick_index;
      req_xon <= |(want_xon & pick_onehot);
      req_sender <= last_sender[pick_index];
      if (want_xon[pick_index]) begin
        req_prefix <= sent_prefix[pick_index];
      end else begin
        req_prefix.len <= cam_entry[pick_index].len + turns_t'(1);
        req_prefix.prefix <= {cam_entry[pick_index].prefix[ROUTE_W-TURN_W-1:0], port_t'(PORT)};
      end
    end
  end

  // SENT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xoff_sent <= '0;
    end else if (req_valid && req_ready) begin
      xoff_sent[req_index] <= !req_xon;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready && !req_xon) sent_prefix[req_index] <= req_prefix;
  end

  always_ff @(posedge clk) begin
    if (grant_valid && (grant_q != '0)) last_sender[IW'(grant_q-oq_t'(1))] <= grant_src;
  end

  assign busy = xoff_sent | ({NSAQ{req_valid}} & (NSAQ'(1) << req_index));

endmodule
