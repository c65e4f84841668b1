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
    output logic [NSAQ-1:0] busy,  // in internal Xoff, an XON is owed or a request is out

    // REQUEST
    output logic req_valid,
    input logic req_ready,
    output logic req_xon,
    output prefix_t req_prefix,
    output port_t req_sender
);

  // The state survives a port reset, because an XOFF that is already out must be followed by
  // its XON, and the CAM entry that named the prefix is gone by then.
  logic [NSAQ-1:0] in_xoff;
  logic [NSAQ-1:0][NPORT-1:0] xoff_owed;  // inputs still to be named
  logic [NSAQ-1:0] xon_owed;
  prefix_t [NSAQ-1:0] event_prefix;  // extended prefix of the entry
  logic [IW-1:0] req_index;

  // LAST GRANT
  // The cell count of a SAQ includes a grant from the next cycle on, so the grant is compared
  // with the threshold then.
  logic grant_seen;
  logic [IW-1:0] grant_seen_index;
  port_t grant_seen_src;

  always_ff @(posedge clk) begin
    if (!rst_n) grant_seen <= 1'b0;
    else grant_seen <= grant_valid && (grant_q != '0);
  end

  always_ff @(posedge clk) begin
    grant_seen_index <= IW'(grant_q - oq_t'(1));
    grant_seen_src   <= grant_src;
  end

  // ENTER AND LEAVE INTERNAL XOFF
  logic [ NSAQ-1:0] granted;
  logic [ NSAQ-1:0] enter;
  logic [ NSAQ-1:0] leave;
  logic [NPORT-1:0] sender_onehot;

  assign sender_onehot = NPORT'(1) << grant_seen_src;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      granted[k] = grant_seen && (grant_seen_index == IW'(k));
      enter[k] = granted[k] && !in_xoff[k] && cam_valid[k] && !port_rst
          && (saq_cells[k] >= out_xoff_cells);
      leave[k] = in_xoff[k] && (port_rst || (saq_cells[k] <= out_xon_cells));
    end
  end

  // A prefix of ten turns stays at ten, because the turn that falls off is zero in every
  // route that can match it.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      if (enter[k]) begin
        event_prefix[k].len <= (cam_entry[k].len == turns_t'(NTURN)) ? cam_entry[k].len
            : cam_entry[k].len + turns_t'(1);
        event_prefix[k].prefix <= {cam_entry[k].prefix[ROUTE_W-TURN_W-1:0], port_t'(PORT)};
      end
    end
  end

  // REQUEST PICK
  // SAQs take turns, and within a SAQ the owed inputs take turns.
  logic [NSAQ-1:0] want;
  logic pick_valid;
  logic [NSAQ-1:0] pick_onehot;
  logic [IW-1:0] pick_index;
  logic pick;
  logic pick_xon;
  logic [NSAQ-1:0] sender_valid;
  logic [NSAQ-1:0][NPORT-1:0] sender_pick;
  port_t [NSAQ-1:0] sender_index;

  always_comb begin
    for (int k = 0; k < NSAQ; k++) want[k] = xon_owed[k] || sender_valid[k];
  end

  assign pick = !req_valid && pick_valid;
  assign pick_xon = |(xon_owed & pick_onehot);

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

  for (genvar k = 0; k < NSAQ; k++) begin : g_sender
    pc_rr_arb #(
        .N(NPORT)
    ) u_sender_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (xoff_owed[k]),
        .advance    (pick && pick_onehot[k] && !pick_xon),
        .grant_valid(sender_valid[k]),
        .grant      (sender_pick[k]),
        .grant_index(sender_index[k])
    );
  end

  // OWED EVENTS
  // Every grant admitted in internal Xoff owes an XOFF to its input, merged with one already
  // owed. Leaving drops them and owes one XON, and entering again drops that.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_xoff   <= '0;
      xoff_owed <= '0;
      xon_owed  <= '0;
    end else begin
      for (int k = 0; k < NSAQ; k++) begin
        if (leave[k]) begin
          in_xoff[k]   <= 1'b0;
          xoff_owed[k] <= '0;
          xon_owed[k]  <= 1'b1;
        end else begin
          if (enter[k]) in_xoff[k] <= 1'b1;
          if (enter[k]) xon_owed[k] <= 1'b0;
          else if (pick && pick_onehot[k] && pick_xon) xon_owed[k] <= 1'b0;
          xoff_owed[k] <= (xoff_owed[k] & ~((pick && pick_onehot[k] && !pick_xon)
              ? sender_pick[k] : '0)) | ((granted[k] && (in_xoff[k] || enter[k]))
              ? sender_onehot : '0);
        end
      end
    end
  end

  // REQUEST REGISTER
  // A waiting XOFF is dropped with the owed ones when its SAQ leaves internal Xoff, and a
  // waiting XON when it enters again, unless the bus takes it in that cycle. Sent later, the
  // XOFF could name an input that sent nothing after the SAQ entered internal Xoff again.
  logic req_dropped;

  assign req_dropped = req_valid && (req_xon ? enter[req_index] : leave[req_index]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (pick) begin
      req_valid <= 1'b1;
    end else if (req_ready || req_dropped) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      req_index  <= pick_index;
      req_xon    <= pick_xon;
      req_prefix <= event_prefix[pick_index];
      req_sender <= sender_index[pick_index];
    end
  end

  assign busy = in_xoff | xon_owed | ({NSAQ{req_valid}} & (NSAQ'(1) << req_index));

endmodule
