// Head select, dequeue and start slots of the output queues of one port.
module pc_outq_dequeue
  import pc_pkg::*;
#(
    parameter  int NSLOT    = 2,  // packets dequeued and not yet started
    localparam int CELL_W   = $clog2(OUT_CELLS),
    localparam int ROOM_W   = REPLAY_W + 1,
    localparam int RECORD_W = ROUTE_W + FSEQ_W  // route, then flow sequence
) (
    input logic clk,
    input logic unit_rst,
    input logic stream_rst,
    input logic flush_now,
    input logic fenced,

    // QUEUE HEADS
    input logic [NOQ-1:0] head_valid,
    input header_t [NOQ-1:0] head_hdr,
    input logic [NOQ-1:0] head_bad,
    input logic [NOQ-1:0] head_ended,
    input logic [NOQ+NSLOT-1:0] held,  // queue heads and the start slots
    input logic [NOQ-1:0] blocked,
    output logic [NOQ-1:0] head_seen,
    output route_t [NSLOT-1:0] slot_route,
    input logic [15:0] hol_timeout,
    output logic [NOQ-1:0] hol_expired,

    // DEQUEUE
    input cred_t pkt_room_cells,
    input logic [ROOM_W-1:0] pkt_room_words,
    output logic deq_valid,
    output oq_t deq_q,
    input logic [CELL_W-1:0] deq_cell,

    // READ START
    input logic rd_start_ready,
    output logic rd_start,
    output logic [CELL_W-1:0] rd_cell,
    output plen_t rd_len,
    output logic rd_discard,
    output logic discard_hol,
    output logic discard_fenced,
    output oq_t discard_q,
    output logic [RECORD_W-1:0] discard_record,

    // HEADER LOAD
    input plen_t words_left,
    input logic out_valid,
    input logic out_sop,
    input logic out_free,
    input pkt_cells_t out_cells,
    input logic sinking,
    output logic header_load,
    output header_t load_hdr,
    output oq_t load_q,
    output logic sink_load,
    output plen_t entry_len,
    output logic [RECORD_W-1:0] entry_record,
    output oq_t entry_q,

    // FLUSH
    output logic [NSLOT-1:0] slot_lost,
    output oq_t [NSLOT-1:0] slot_lost_q,
    output logic [NSLOT-1:0][RECORD_W-1:0] slot_lost_record
);

  logic [NOQ-1:0] in_slot;
  header_t deq_hdr;
  logic sel_discard;
  logic sel_hol;
  logic sel_fenced;
  cred_t pending_cells;
  logic [ROOM_W-1:0] pending_words;
  logic [ROOM_W-1:0] words_ahead;
  logic slot_free;
  logic slot_expire;

  // HEAD SELECT AND DEQUEUE
  pc_outq_pick u_pick (
      .clk           (clk),
      .unit_rst      (unit_rst),
      .stream_rst    (stream_rst),
      .flush_now     (flush_now),
      .fenced        (fenced),
      .head_valid    (head_valid),
      .head_hdr      (head_hdr),
      .head_bad      (head_bad),
      .head_ended    (head_ended),
      .held          (held[NOQ-1:0]),
      .blocked       (blocked),
      .hol_timeout   (hol_timeout),
      .hol_expired   (hol_expired),
      .in_slot       (in_slot),
      .header_load   (header_load),
      .load_q        (load_q),
      .slot_expire   (slot_expire),
      .expire_q      (entry_q),
      .head_seen     (head_seen),
      .pkt_room_cells(pkt_room_cells),
      .pkt_room_words(pkt_room_words),
      .pending_cells (pending_cells),
      .pending_words (pending_words),
      .words_ahead   (words_ahead),
      .slot_free     (slot_free),
      .sinking       (sinking),
      .deq_valid     (deq_valid),
      .deq_q         (deq_q),
      .deq_hdr       (deq_hdr),
      .sel_discard   (sel_discard),
      .sel_hol       (sel_hol),
      .sel_fenced    (sel_fenced)
  );

  // START SLOTS
  pc_outq_slots #(
      .NSLOT(NSLOT)
  ) u_slots (
      .clk             (clk),
      .stream_rst      (stream_rst),
      .flush_now       (flush_now),
      .deq_valid       (deq_valid),
      .deq_q           (deq_q),
      .deq_cell        (deq_cell),
      .deq_hdr         (deq_hdr),
      .sel_discard     (sel_discard),
      .sel_hol         (sel_hol),
      .sel_fenced      (sel_fenced),
      .slot_free       (slot_free),
      .slot_held       (held[NOQ+:NSLOT]),
      .hol_expired     (hol_expired),
      .slot_route      (slot_route),
      .in_slot         (in_slot),
      .slot_expire     (slot_expire),
      .rd_start_ready  (rd_start_ready),
      .rd_start        (rd_start),
      .rd_cell         (rd_cell),
      .rd_len          (rd_len),
      .rd_discard      (rd_discard),
      .discard_hol     (discard_hol),
      .discard_fenced  (discard_fenced),
      .discard_q       (discard_q),
      .discard_record  (discard_record),
      .words_left      (words_left),
      .out_valid       (out_valid),
      .out_sop         (out_sop),
      .out_free        (out_free),
      .out_cells       (out_cells),
      .sinking         (sinking),
      .header_load     (header_load),
      .load_hdr        (load_hdr),
      .load_q          (load_q),
      .sink_load       (sink_load),
      .entry_len       (entry_len),
      .entry_record    (entry_record),
      .entry_q         (entry_q),
      .pending_cells   (pending_cells),
      .pending_words   (pending_words),
      .words_ahead     (words_ahead),
      .slot_lost       (slot_lost),
      .slot_lost_q     (slot_lost_q),
      .slot_lost_record(slot_lost_record)
  );

endmodule
