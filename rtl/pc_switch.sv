// Eight-port lossless cut-through switch with congestion isolation.
module pc_switch
  import pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINKS
    input  logic [NPORT-1:0][WORD_W-1:0] rx_data_i,
    input  logic [NPORT-1:0]             rx_ctrl_i,
    input  logic [NPORT-1:0]             rx_valid_i,
    output logic [NPORT-1:0][WORD_W-1:0] tx_data_o,
    output logic [NPORT-1:0]             tx_ctrl_o,
    input  logic [NPORT-1:0]             phy_link_up_i,
    output logic [NPORT-1:0]             phy_retrain_o,

    // APB4 SLAVE
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,
    output logic        irq_o
);

  localparam int NERR = NPORT * 5 + 2;  // five per port, then allocator and crossbar
  localparam int NRAS = NERR + 2 * NPORT;  // then the discard events of each output and input

  pc_cfg_if cfg ();
  pc_ras_if ras ();
  pc_conn_if conn ();
  pc_notify_if notify_bcast ();

  pc_req_if req[NPORT] ();
  pc_room_if room[NPORT] ();
  pc_beat_if beat_in[NPORT] ();
  pc_beat_if beat_out[NPORT] ();
  pc_notify_if notify_req[NPORT] ();
  pc_stat_if stat[NPORT] ();
  pc_obs_if obs[NPORT] ();
  pc_err_if err[NERR] ();
  pc_err_if drop_err[NPORT] ();
  pc_err_if in_drop_err[NPORT] ();
  pc_err_if ras_err[NRAS] ();

  // PORTS
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    pc_rxpkt_if rxpkt ();
    pc_linkctl_if linkctl ();
    pc_fclink_if fclink ();
    pc_bufstat_if bufstat ();
    pc_txpkt_if txpkt ();

    assign stat[p].link_up = fclink.link_up;

    pc_lrx #(
        .PORT(p)
    ) u_lrx (
        .clk       (clk),
        .rst_n     (rst_n),
        .rx_data_i (rx_data_i[p]),
        .rx_ctrl_i (rx_ctrl_i[p]),
        .rx_valid_i(rx_valid_i[p]),
        .cfg       (cfg),
        .link      (fclink),
        .ctl       (linkctl),
        .pkt       (rxpkt),
        .stat      (stat[p]),
        .err       (err[p*5+0])
    );

    pc_ltx #(
        .PORT(p)
    ) u_ltx (
        .clk      (clk),
        .rst_n    (rst_n),
        .tx_data_o(tx_data_o[p]),
        .tx_ctrl_o(tx_ctrl_o[p]),
        .cfg      (cfg),
        .link     (fclink),
        .ctl      (linkctl),
        .pkt      (txpkt),
        .stat     (stat[p]),
        .err      (err[p*5+1])
    );

    pc_fc #(
        .PORT(p)
    ) u_fc (
        .clk            (clk),
        .rst_n          (rst_n),
        .phy_link_up_i  (phy_link_up_i[p]),
        .phy_retrain_o  (phy_retrain_o[p]),
        .cfg            (cfg),
        .link           (fclink),
        .ctl            (linkctl),
        .bufstat        (bufstat),
        .err            (err[p*5+2])
    );

    pc_inq #(
        .PORT(p)
    ) u_inq (
        .clk     (clk),
        .rst_n   (rst_n),
        .cfg     (cfg),
        .pkt     (rxpkt),
        .req     (req[p]),
        .beat    (beat_in[p]),
        .bufstat (bufstat),
        .notify  (notify_bcast),
        .stat    (stat[p]),
        .obs     (obs[p]),
        .err     (err[p*5+3]),
        .drop_err(in_drop_err[p])
    );

    pc_outq #(
        .PORT(p)
    ) u_outq (
        .clk     (clk),
        .rst_n   (rst_n),
        .cfg     (cfg),
        .beat    (beat_out[p]),
        .room    (room[p]),
        .pkt     (txpkt),
        .ctl     (linkctl),
        .notify  (notify_req[p]),
        .stat    (stat[p]),
        .obs     (obs[p]),
        .err     (err[p*5+4]),
        .drop_err(drop_err[p])
    );
  end

  // SHARED UNITS
  pc_alloc u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (req),
      .room (room),
      .conn (conn),
      .err  (err[NPORT*5+0])
  );

  pc_xbar u_xbar (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .conn    (conn),
      .beat_in (beat_in),
      .beat_out(beat_out),
      .err     (err[NPORT*5+1])
  );

  pc_notify u_notify (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .req  (notify_req),
      .bcast(notify_bcast)
  );

  // ERROR EVENTS
  for (genvar i = 0; i < NERR; i++) begin : g_err
    assign ras_err[i].ev = err[i].ev;
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_drop_err
    assign ras_err[NERR+p].ev = drop_err[p].ev;
    assign ras_err[NERR+NPORT+p].ev = in_drop_err[p].ev;
  end

  pc_ras #(
      .NERR(NRAS)
  ) u_ras (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .err  (ras_err),
      .ras  (ras)
  );

  pc_csr u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .pready_o (pready_o),
      .prdata_o (prdata_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cfg      (cfg),
      .ras      (ras),
      .stat     (stat)
  );

endmodule
