// CAM, isolation control and internal notification of the isolation queues of one output.
module pc_outq_saq
  import pc_pkg::*;
#(
    parameter  int PORT    = 0,
    parameter  int NROUTE  = NOQ,
    parameter  int COUNT_W = 8,             // packets per queue, modulo
    localparam int IW      = $clog2(NSAQ),
    localparam int OVF_W   = $clog2(NOVF)
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst,
    input logic port_reset,
    input logic iso_en,
    input logic [15:0] refresh_cycles,
    input cell_cnt_t out_xoff_cells,
    input cell_cnt_t out_xon_cells,

    // LINK XOFF AND XON
    input logic cw_valid,
    input cw_type_e cw_type,
    input logic [BODY_PLEN_LSB+PLEN_TURNS_W-1:0] cw_body,

    // QUEUE EVENTS
    input logic grant_valid,
    input oq_t grant_q,
    input port_t grant_src,
    input logic deq_valid,
    input oq_t deq_q,
    input logic drop_valid,
    input oq_t drop_q,
    input logic cancel_valid,
    input oq_t cancel_q,
    input logic [COUNT_W-1:0] cancel_behind,
    input logic [NOQ-1:0] queue_empty,
    input cell_cnt_t [NSAQ-1:0] saq_cells,  // granted and not yet freed

    // CAM AND OVERFLOW TABLE
    output logic [NSAQ-1:0] cam_valid,
    output prefix_t [NSAQ-1:0] cam_entry,
    output logic [NSAQ-1:0] cam_lost,
    output prefix_t [NSAQ-1:0] room_entry,  // entries as the allocator reads them
    output logic cam_change,
    output logic [ERR_ADDR_W-1:0] refused_addr,
    output logic cam_repair_valid,
    output logic [IW-1:0] cam_repair_index,
    output logic cam_lost_valid,
    output logic [IW-1:0] cam_lost_index,
    output logic [NSAQ-1:0] xoff,
    output logic [NOVF-1:0] ovf_valid,
    output prefix_t [NOVF-1:0] ovf_entry,
    output logic ovf_repair_valid,
    output logic [OVF_W-1:0] ovf_repair_index,
    output logic [NOVF-1:0] ovf_lost,
    output logic overflow_refused,

    // HEAD STATE
    input route_t [NROUTE-1:0] head_route,
    output logic [NROUTE-1:0] held,
    output logic [NOQ-1:0] blocked,

    // NOTIFICATION
    output logic req_valid,
    input logic req_ready,
    output logic req_xon,
    output prefix_t req_prefix,
    output port_t req_sender
);

  logic cam_set_valid;
  logic [IW-1:0] cam_set_index;
  prefix_t cam_set_prefix;
  logic cam_free_valid;
  logic [IW-1:0] cam_free_index;
  logic [NSAQ-1:0] notify_busy;

  // CAM
  // verilator lint_off UNUSEDSIGNAL
  // The allocator does the output lookup, so this port of the CAM is left unused.
  logic cam_lookup_hit;
  logic [IW-1:0] cam_lookup_index;
  logic [NSAQ-1:0] cam_lookup_match;
  // verilator lint_on UNUSEDSIGNAL

  pc_cam #(
      .N(NSAQ)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (port_reset),
      .set_valid   (cam_set_valid),
      .set_index   (cam_set_index),
      .set_prefix  (cam_set_prefix),
      .free_valid  (cam_free_valid),
      .free_index  (cam_free_index),
      .lookup_route('0),
      .lookup_hit  (cam_lookup_hit),
      .lookup_index(cam_lookup_index),
      .entry_valid (cam_valid),
      .entry       (cam_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      // The copies are compared only in the input queues.
      .entry_copy  (),
      .entry_second(),
      /* verilator lint_on PINCONNECTEMPTY */
      .entry_lost  (cam_lost),
      .lookup_match(cam_lookup_match),
      .repair_valid(cam_repair_valid),
      .repair_index(cam_repair_index),
      .lost_valid  (cam_lost_valid),
      .lost_index  (cam_lost_index)
  );

  // ISOLATION CONTROL
  pc_outq_iso #(
      .NROUTE (NROUTE),
      .COUNT_W(COUNT_W)
  ) u_iso (
      .clk             (clk),
      .rst             (unit_rst),
      .iso_en          (iso_en),
      .refresh_cycles  (refresh_cycles),
      .cw_valid        (cw_valid),
      .cw_type         (cw_type),
      .cw_body         (cw_body),
      .grant_valid     (grant_valid),
      .grant_q         (grant_q),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .drop_valid      (drop_valid),
      .drop_q          (drop_q),
      .cancel_valid    (cancel_valid),
      .cancel_q        (cancel_q),
      .cancel_behind   (cancel_behind),
      .queue_empty     (queue_empty),
      .notify_busy     (notify_busy),
      .cam_set_valid   (cam_set_valid),
      .cam_set_index   (cam_set_index),
      .cam_set_prefix  (cam_set_prefix),
      .cam_free_valid  (cam_free_valid),
      .cam_free_index  (cam_free_index),
      .cam_valid       (cam_valid),
      .cam_entry       (cam_entry),
      .cam_entry_q     (room_entry),
      .cam_lost        (cam_lost),
      .cam_change      (cam_change),
      .xoff            (xoff),
      .ovf_valid       (ovf_valid),
      .ovf_entry       (ovf_entry),
      .ovf_repair_valid(ovf_repair_valid),
      .ovf_repair_index(ovf_repair_index),
      .ovf_lost        (ovf_lost),
      .head_route      (head_route),
      .held            (held),
      .blocked         (blocked),
      .overflow_refused(overflow_refused)
  );

  assign refused_addr = ERR_ADDR_W'(cam_set_prefix.prefix);

  // ENTRIES FOR THE ALLOCATOR
  // The allocator reads the entries from flops. They are reloaded in every cycle from the copy
  // with good parity and written together with the CAM, so they equal its entries except on a
  // lost entry, for which the output drops ready.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NSAQ; k++) begin
      if (cam_set_valid && (cam_set_index == IW'(k))) room_entry[k] <= cam_set_prefix;
      else room_entry[k] <= cam_entry[k];
    end
  end

  // NOTIFICATION
  pc_outq_notify #(
      .PORT(PORT)
  ) u_notify (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_rst      (port_reset),
      .out_xoff_cells(out_xoff_cells),
      .out_xon_cells (out_xon_cells),
      .cam_valid     (cam_valid & ~cam_lost),
      .cam_entry     (cam_entry),
      .saq_cells     (saq_cells),
      .grant_valid   (grant_valid),
      .grant_q       (grant_q),
      .grant_src     (grant_src),
      .busy          (notify_busy),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_xon       (req_xon),
      .req_prefix    (req_prefix),
      .req_sender    (req_sender)
  );

endmodule
