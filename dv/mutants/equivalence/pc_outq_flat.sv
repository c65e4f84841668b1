// Output queues with flat ports, for equivalence runs.
module pc_outq_flat
  import pc_pkg::*;
#(
    parameter int PORT = 5
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic iso_en,
    input cell_cnt_t xoff_cells,
    input cell_cnt_t xon_cells,
    input cell_cnt_t out_xoff_cells,
    input cell_cnt_t out_xon_cells,
    input logic [7:0] credit_window,
    input logic [15:0] refresh_cycles,
    input logic [15:0] ack_timeout,
    input logic [15:0] hol_timeout,
    input logic [3:0] retrain_limit,
    input logic [NPORT-1:0] port_rst,
    input logic [NPORT-1:0] port_fence,

    // CROSSBAR
    input logic beat_valid,
    output logic beat_ready,
    input logic [ROW_W-1:0] beat_data,
    input logic [ROW_WORDS-1:0] beat_wmask,
    input logic beat_sop,
    input logic beat_eop,
    input logic beat_bad,
    input logic [CRC32_W-1:0] beat_crc,
    input port_t beat_port,
    input oq_t beat_oq,

    // ALLOCATOR
    output logic room_ready,
    output logic [NSAQ-1:0] room_cam_valid,
    output prefix_t [NSAQ-1:0] room_cam_entry,
    output logic room_cam_change,
    output logic room_free_valid,
    output oq_t room_free_q,
    output pkt_cells_t room_free_cells,
    input logic room_grant_valid,
    input oq_t room_grant_q,
    input port_t room_grant_src,
    input pkt_cells_t room_grant_cells,

    // TRANSMITTER
    input cred_t pkt_room_cells,
    input logic [REPLAY_W:0] pkt_room_words,
    output logic pkt_valid,
    input logic pkt_ready,
    output logic [WORD_W-1:0] pkt_data,
    output logic pkt_sop,  // only while pkt_valid is high
    output pkt_cells_t pkt_cells,
    output logic pkt_eop,
    output logic pkt_bad,
    output logic [CRC32_W-1:0] pkt_crc,

    // LINK CONTROL WORDS
    input logic ctl_cw_valid,
    input cw_type_e ctl_cw_type,
    input logic [CW_BODY_W-1:0] ctl_cw_body,

    // NOTIFICATION, STATISTICS AND ERRORS
    output logic notify_valid,
    input logic notify_ready,
    output logic notify_xon,
    output prefix_t notify_prefix,
    output port_t notify_sender,
    output logic stat_out_drop,
    output logic [NSAQ-1:0] stat_out_saq_valid,
    output err_event_t err_ev
);

  pc_cfg_if cfg ();
  pc_beat_if beat ();
  pc_room_if room ();
  pc_txpkt_if pkt ();
  pc_linkctl_if ctl ();
  pc_notify_if notify ();
  pc_stat_if stat ();
  pc_err_if err ();

  assign cfg.iso_en = iso_en;
  assign cfg.xoff_cells = xoff_cells;
  assign cfg.xon_cells = xon_cells;
  assign cfg.out_xoff_cells = out_xoff_cells;
  assign cfg.out_xon_cells = out_xon_cells;
  assign cfg.credit_window = credit_window;
  assign cfg.refresh_cycles = refresh_cycles;
  assign cfg.ack_timeout = ack_timeout;
  assign cfg.hol_timeout = hol_timeout;
  assign cfg.retrain_limit = retrain_limit;
  assign cfg.port_rst = port_rst;
  assign cfg.port_fence = port_fence;

  assign beat.valid = beat_valid;
  assign beat_ready = beat.ready;
  assign beat.data = beat_data;
  assign beat.wmask = beat_wmask;
  assign beat.sop = beat_sop;
  assign beat.eop = beat_eop;
  assign beat.bad = beat_bad;
  assign beat.crc = beat_crc;
  assign beat.port = beat_port;
  assign beat.oq = beat_oq;

  assign room_ready = room.ready;
  assign room_cam_valid = room.cam_valid;
  assign room_cam_entry = room.cam_entry;
  assign room_cam_change = room.cam_change;
  assign room_free_valid = room.free_valid;
  assign room_free_q = room.free_q;
  assign room_free_cells = room.free_cells;
  assign room.grant_valid = room_grant_valid;
  assign room.grant_q = room_grant_q;
  assign room.grant_src = room_grant_src;
  assign room.grant_cells = room_grant_cells;

  // The header flag means nothing without valid, so it is compared only with valid
  assign pkt.room_cells = pkt_room_cells;
  assign pkt.room_words = pkt_room_words;
  assign pkt.ready = pkt_ready;
  assign pkt_valid = pkt.valid;
  assign pkt_data = pkt.data;
  assign pkt_sop = pkt.sop && pkt.valid;
  assign pkt_cells = pkt.cells;
  assign pkt_eop = pkt.eop;
  assign pkt_bad = pkt.bad;
  assign pkt_crc = pkt.crc;

  assign ctl.cw_valid = ctl_cw_valid;
  assign ctl.cw_type = ctl_cw_type;
  assign ctl.cw_body = ctl_cw_body;

  assign notify_valid = notify.valid;
  assign notify.ready = notify_ready;
  assign notify_xon = notify.xon;
  assign notify_prefix = notify.prefix;
  assign notify_sender = notify.sender;
  assign stat_out_drop = stat.out_drop;
  assign stat_out_saq_valid = stat.out_saq_valid;
  assign err_ev = err.ev;

  pc_outq #(
      .PORT(PORT)
  ) u_outq (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .beat  (beat),
      .room  (room),
      .pkt   (pkt),
      .ctl   (ctl),
      .notify(notify),
      .stat  (stat),
      .err   (err)
  );

endmodule
