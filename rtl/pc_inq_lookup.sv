// Two-stage header lookup and commit of the input queues.
module pc_inq_lookup
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // STAGE 1, HEADER FROM THE RECEIVER
    input logic               hdr_valid,
    input header_t            hdr,
    input route_t             route_in,
    input port_t              out_port,
    input logic    [NSAQ-1:0] lookup_match,  // CAM at the start of this cycle
    input cell_cnt_t          avail_cells,

    // CAM WRITES OF THIS CYCLE
    input logic                set_valid,
    input logic    [SAQ_W-1:0] set_index,
    input prefix_t             set_prefix,
    input prefix_t [ NSAQ-1:0] entry,

    // STAGE 2, COMMIT
    input  logic                  fenced,         // registered, from the cycle before
    input  logic                  busy,           // lost CAM entry or buffer flush
    input  logic      [ NSAQ-1:0] entry_full,     // reserve below the header's cells
    output logic      [ NSAQ-1:0] stage_match,    // header in stage 2 matches the entry
    output logic                  stage_valid,
    output logic                  enq_valid,
    output iq_t                   enq_q,
    output logic      [ NSAQ-1:0] enq_saq,        // enq_valid into each SAQ
    output header_t               enq_hdr,
    output route_t                enq_route,
    output pkt_cells_t            enq_cells,
    output logic                  refused,
    output logic                  bound_refused,
    output logic      [SAQ_W-1:0] bound_index,
    output logic                  credit_error,
    output logic                  hdr_resp_valid,
    output logic                  hdr_accept,
    output logic                  hdr_busy
);

  logic [NSAQ-1:0] match_next;
  turns_t [NSAQ-1:0] len_next;
  logic [NSAQ-1:0] hit_next;
  logic [NSAQ-1:0] match_set;  // with the entry written in this cycle
  turns_t [NSAQ-1:0] len_set;
  logic [NSAQ-1:0] hit_set;
  logic stage_fits;
  port_t stage_out;
  logic hit;
  logic [SAQ_W-1:0] hit_index;
  logic [NSAQ-1:0] hit_onehot;
  logic bound_full;
  logic refuse_busy;

  // STAGE 1
  // A CAM entry written in this cycle is folded into the registered vector, so stage 2 sees the
  // CAM as it stands at the start of the commit cycle. The write comes late, so the vector is
  // formed with and without it and the write only selects. An entry that a header in stage 1
  // matches is held and never freed in that cycle, so a free changes no match here.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      match_next[k] = lookup_match[k];
      len_next[k]   = entry[k].len;
      match_set[k]  = match_next[k];
      len_set[k]    = len_next[k];
      if (set_index == SAQ_W'(k)) begin
        match_set[k] = prefix_match(route_in, set_prefix);
        len_set[k]   = set_prefix.len;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_resp_valid <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      hdr_resp_valid <= hdr_valid;
      stage_valid <= hdr_valid && !flush;
    end
  end

  // The longest match wins and the lowest entry breaks a tie. Every pair is compared at once,
  // and the winner is registered with the match, so the commit starts from flops.
  always_comb begin
    for (int k = 0; k < NSAQ; k++) begin
      hit_next[k] = match_next[k];
      for (int j = 0; j < NSAQ; j++) begin
        if (j < k && match_next[j] && len_next[j] >= len_next[k]) hit_next[k] = 1'b0;
        if (j > k && match_next[j] && len_next[j] > len_next[k]) hit_next[k] = 1'b0;
      end
    end
    for (int k = 0; k < NSAQ; k++) begin
      hit_set[k] = match_set[k];
      for (int j = 0; j < NSAQ; j++) begin
        if (j < k && match_set[j] && len_set[j] >= len_set[k]) hit_set[k] = 1'b0;
        if (j > k && match_set[j] && len_set[j] > len_set[k]) hit_set[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_valid) begin
      stage_match <= set_valid ? match_set : match_next;
      hit_onehot <= set_valid ? hit_set : hit_next;
      stage_fits <= avail_cells >= cell_cnt_t'(cells_of(hdr.len));
      stage_out <= out_port;
      enq_hdr <= hdr;
      enq_route <= route_in;
      enq_cells <= cells_of(hdr.len);
    end
  end

  // STAGE 2
  // The bound of every entry is checked before the winner is selected, to keep the commit off
  // a chain of selects.
  always_comb begin
    hit_index = '0;
    for (int k = 0; k < NSAQ; k++) begin
      if (hit_onehot[k]) hit_index = SAQ_W'(k);
    end
  end

  // A SAQ packet takes its cells from the reserve, so the bound check is also its room check.
  assign hit = hit_onehot != '0;
  assign bound_full = (hit_onehot & entry_full) != '0;
  assign refuse_busy = busy || bound_full;
  assign enq_q = hit ? iq_t'(IQ_SAQ_BASE + int'(hit_index)) : iq_t'(stage_out);
  // The responses leave out a port reset of this cycle, which holds the receiver in reset and
  // makes it drop them, so the reset does not reach them from the port.
  assign hdr_accept = stage_valid && !fenced && !refuse_busy && (hit || stage_fits);
  assign enq_valid = hdr_accept && !flush;
  assign enq_saq = enq_valid ? hit_onehot : '0;
  assign refused = stage_valid && !enq_valid;
  assign bound_refused = stage_valid && !flush && !fenced && bound_full;
  assign bound_index = hit_index;
  assign credit_error = stage_valid && !flush && !fenced && !refuse_busy && !hit && !stage_fits;
  assign hdr_busy = hdr_resp_valid && stage_valid && !fenced && refuse_busy;

endmodule
