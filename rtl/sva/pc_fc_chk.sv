// Link state, credit and control-word checks for pc_fc.
module pc_fc_chk
  import pc_pkg::*;
(
    input logic clk,
    input logic srst,
    input logic phy_up,  // phy_link_up_i, registered
    input logic phy_retrain_o,
    input logic link_up,
    input logic seq_restart,
    input logic resume,
    input logic cw_req,
    input cw_type_e cw_type,
    input logic [CW_BODY_W-1:0] cw_body,
    input logic cw_ready,
    input logic reply_sent,
    input logic up_restart,
    input cred_t tx_limit,
    input cred_t tx_charge,
    input cred_t tx_gap,
    input cred_t tx_room,
    input cred_t adv_limit,
    input logic xoff_req,
    input logic xoff_ack,
    input cred_t rx_count,
    input cell_cnt_t promised_cells
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (srst);

  // A reset may last one cycle, and disable iff is tested only when a consequent is evaluated,
  // so an antecedent that a later cycle completes samples the reset itself.

  logic cw_taken;

  assign cw_taken = cw_req && cw_ready;

  // LINK STATE
  a_up_needs_phy :
  assert property (link_up |-> $past(phy_up));
  a_up_needs_reply :
  assert property (link_up && !$past(link_up) |-> $past(reply_sent));
  a_pulse_on_up :
  assert property (seq_restart || resume |-> link_up && !$past(link_up));
  a_restart_or_resume :
  assert property (!(seq_restart && resume));
  a_retrain_not_up :
  assert property (phy_retrain_o |-> !link_up);

  // WORDS TO SEND
  a_init_not_up :
  assert property (cw_req && cw_type == CW_INIT |-> !link_up);
  a_others_up :
  assert property (cw_req && cw_type != CW_INIT |-> link_up);
  a_word_held :
  assert property (cw_req && !cw_taken && link_up |=> !link_up || !phy_up || (cw_req && $stable(
      cw_type
  )));
  a_xoff_body_held :
  assert property (cw_req && !cw_taken && link_up && cw_type inside {CW_XOFF, CW_XON} |=>
      !link_up || !phy_up || $stable(
      cw_body
  ));
  a_credit_gap :
  assert property (cw_taken && cw_type == CW_CREDIT |=>
      !(cw_taken && cw_type == CW_CREDIT) [* CTRL_MIN_GAP - 1]);
  a_xoff_ack :
  assert property (xoff_ack |-> xoff_req);
  a_xoff_req_held :
  assert property (!srst && xoff_req && !xoff_ack |=> xoff_req);
  a_xoff_ack_gap :
  assert property (xoff_ack |=> !xoff_ack);

  // TRANSMIT ROOM
  cred_t room_gap;

  assign room_gap = tx_limit - tx_charge;

  a_gap_matches :
  assert property (tx_gap == room_gap);
  a_room_matches :
  assert property (tx_room == ((room_gap != '0 && !room_gap[CRED_W-1]) ? room_gap : '0));

  // LIMITS NEVER MOVE BACK
  // A reset may last one cycle, so the first cycle after it is not compared with the cycle
  // before, which held the values from before the reset.
  cred_t tx_step;
  cred_t adv_step;

  assign tx_step  = tx_limit - $past(tx_limit);
  assign adv_step = adv_limit - $past(adv_limit);

  a_tx_limit_forward :
  assert property (!$past(srst) && !$past(up_restart) |-> !tx_step[CRED_W-1]);
  a_adv_limit_forward :
  assert property (!$past(srst) && !$past(up_restart) |-> !adv_step[CRED_W-1]);

  // PROMISED CELLS
  // The figure is taken from a received count that is never ahead of the current one, so it
  // covers L - R of the cycle before.
  cred_t promise_gap;
  logic  promise_positive;

  assign promise_gap = adv_limit - rx_count;
  assign promise_positive = promise_gap != '0 && !promise_gap[CRED_W-1];

  a_promised_cleared :
  assert property (seq_restart |-> promised_cells == '0);
  a_promised_covers :
  assert property (!srst && !up_restart && promise_positive
      && promise_gap < cred_t'(2 ** CELL_CNT_W) |=>
      promised_cells >= cell_cnt_t'($past(
      promise_gap
  )));

endmodule

bind pc_fc pc_fc_chk u_pc_fc_chk (
    .clk           (clk),
    .srst          (srst),
    .phy_up        (phy_up),
    .phy_retrain_o (phy_retrain_o),
    .link_up       (link.link_up),
    .seq_restart   (link.seq_restart),
    .resume        (link.resume),
    .cw_req        (link.cw_req),
    .cw_type       (link.cw_type),
    .cw_body       (link.cw_body),
    .cw_ready      (link.cw_ready),
    .reply_sent    (reply_sent),
    .up_restart    (up_restart),
    .tx_limit      (tx_limit),
    .tx_charge     (tx_charge),
    .tx_gap        (tx_gap),
    .tx_room       (link.tx_room),
    .adv_limit     (adv_limit),
    .xoff_req      (bufstat.xoff_req),
    .xoff_ack      (bufstat.xoff_ack),
    .rx_count      (rx_count),
    .promised_cells(bufstat.promised_cells)
);
