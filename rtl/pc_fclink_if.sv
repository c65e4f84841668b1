// Link state, transmit credits and control-word requests between flow control and the link units.
interface pc_fclink_if;
  import pc_pkg::*;

  // LINK STATE
  logic link_up;  // INIT exchange complete, packets may flow
  logic seq_restart;  // pulse, sequences restart and the replay buffer is discarded
  logic resume;  // pulse, retrain with resume, unacknowledged packets are replayed
  logic retrain_req;  // from the transmitter, too many replays without progress
  logic restart_req;  // from the transmitter, the next bring-up must be without resume
  logic phy_up;  // phy_link_up_i registered, in step with the receiver's input register
  logic retrain;  // phy_retrain_o, received words are ignored

  // TRANSMIT CREDITS
  cred_t tx_room;  // cells the transmitter may still start, limit minus charge
  cred_t tx_charge;  // cumulative charge, carried in START
  logic charge_valid;  // from the transmitter, a START is on tx_data_o
  pkt_cells_t charge_cells;

  // CONTROL WORDS TO SEND
  logic cw_req;
  cw_type_e cw_type;
  logic [CW_BODY_W-1:0] cw_body;
  logic cw_ready;  // from the transmitter, a word is taken this cycle if cw_req is set

  modport fc(
      output link_up,
      output seq_restart,
      output resume,
      output phy_up,
      output retrain,
      input retrain_req,
      input restart_req,
      output tx_room,
      output tx_charge,
      input charge_valid,
      input charge_cells,
      output cw_req,
      output cw_type,
      output cw_body,
      input cw_ready
  );

  modport ltx(
      input link_up,
      input seq_restart,
      input resume,
      output retrain_req,
      output restart_req,
      input tx_room,
      input tx_charge,
      output charge_valid,
      output charge_cells,
      input cw_req,
      input cw_type,
      input cw_body,
      output cw_ready
  );

  modport lrx(input link_up, input seq_restart, input phy_up, input retrain);

  modport mon(
      input link_up,
      input seq_restart,
      input resume,
      input phy_up,
      input retrain,
      input retrain_req,
      input restart_req,
      input tx_room,
      input tx_charge,
      input charge_valid,
      input charge_cells,
      input cw_req,
      input cw_type,
      input cw_body,
      input cw_ready
  );
endinterface
