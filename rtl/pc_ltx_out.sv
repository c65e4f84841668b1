// Output word of the link transmitter: CHARGE timing, candidate words and the output register.
module pc_ltx_out
  import pc_pkg::*;
  import pc_crc_pkg::*;
#(
    parameter int TIMER_W = 16
) (
    input logic clk,
    input logic srst,
    output logic [WORD_W-1:0] tx_data_o,
    output logic tx_ctrl_o,

    // LINK AND CREDITS
    input logic on_line,
    input logic retrain_hold,  // phy_retrain_o is high in the next cycle, or may be
    input logic start_open,
    input logic seq_restart,
    input logic charge_valid,
    input cred_t tx_room,
    input cred_t tx_charge,
    input logic [TIMER_W-1:0] refresh_cycles,

    // CONTROL WORDS
    input lseq_t ack_seq,
    input logic nak_busy,
    input logic send_nak,
    input logic send_ack,
    input logic cw_head_valid,
    input cw_type_e cw_head_type,
    input logic [CW_BODY_W-1:0] cw_head_body,

    // FIRST TRANSMISSION
    input logic tx_idle,
    input logic tx_words,  // header or payload words go next
    input logic tx_end,  // END or END_NULL goes next
    input logic sk_valid,
    input logic [WORD_W-1:0] sk_data,
    input logic head_sop,
    input pkt_cells_t head_cells,
    input lseq_t next_seq,
    input logic [CRC16_W-1:0] next_seq_check,  // check share of next_seq in a START body
    input logic pkt_bad,
    input logic [CRC32_W-1:0] pkt_crc,
    input logic send_start,

    // REPLAY
    input logic rb_broken,
    input logic rp_busy_live,
    input logic rp_slot,
    input logic rp_charging,
    input logic rp_waiting,
    input logic rp_start_ready,
    input logic rp_end_ready,
    input pkt_cells_t rp_cells,
    input lseq_t rp_seq,
    input logic [CRC16_W-1:0] rp_seq_check,  // check share of rp_seq in a START body
    input logic [CRC32_W-1:0] rp_crc,
    input logic rb_pop_ready,
    input logic [WORD_W-1:0] rb_head_data
);

  // CHECK FIELD OF A CONTROL WORD
  localparam int CHECKED_W = CW_TYPE_W + CW_BODY_W;
  localparam logic [CRC16_W-1:0] ZERO_CHECK = crc16_ctrl('0);
  localparam logic [CRC16_W-1:0] START_CHECK = crc16_ctrl({CW_START, CW_BODY_W'(0)});
  localparam logic [CRC16_W-1:0] CHARGE_CHECK = crc16_ctrl({CW_CHARGE, CW_BODY_W'(0)});

  function automatic logic [CRC16_W-1:0] check_field(input logic [CHECKED_W-1:0] word);
    return ZERO_CHECK ^ crc16_data_part(word);
  endfunction

  // CHARGE WHILE SHORT OF CREDITS
  // The cells of the next new packet are not visible here, so a wait is assumed whenever the
  // room is below the largest packet. CHARGE is harmless then, because it never moves the
  // receiver's count past what it will see in the next START.
  logic [TIMER_W-1:0] charge_timer;
  logic [TIMER_W-1:0] charge_timer_step;
  logic credit_wait;
  logic credit_wait_live;  // credit_wait on a live link
  logic charge_tick;  // registered compare of the timer with the refresh period
  logic charge_due;
  logic send_charge;

  assign credit_wait = on_line && credit_wait_live;
  assign credit_wait_live = tx_idle && !rb_broken &&
      ((rp_waiting && cred_t'(rp_cells) > tx_room) ||
       (!rp_busy_live && tx_room < CRED_W'(MAX_PKT_CELLS)));
  assign charge_timer_step = charge_timer + TIMER_W'(1);
  assign charge_due = rp_slot && start_open && tx_idle &&
      (rp_charging || (charge_tick && credit_wait));
  assign send_charge = charge_due && !send_start;

  always_ff @(posedge clk) begin
    if (srst || !credit_wait || send_charge) begin
      charge_timer <= '0;
      charge_tick  <= 1'b0;
    end else if (!charge_tick) begin
      charge_timer <= charge_timer_step;
      charge_tick  <= refresh_cycles != '0 && charge_timer_step >= refresh_cycles;
    end else begin
      charge_tick <= refresh_cycles != '0 && charge_timer >= refresh_cycles;
    end
  end

  // OUTPUT WORD
  // Every candidate word is formed whole with its check field, so that the decisions, which
  // settle late in the cycle, only select. The check field of a word is linear in its bits,
  // and the shares of the sequence numbers are registered with them.
  localparam logic [WORD_W-1:0] IDLE_WORD = {
    crc16_ctrl({CW_IDLE, CW_BODY_W'(0)}), CW_IDLE, CW_BODY_W'(0)
  };

  function automatic logic [WORD_W-1:0] control_word(input cw_type_e kind,
                                                     input logic [CW_BODY_W-1:0] body);
    return {check_field({kind, body}), kind, body};
  endfunction

  logic packet_data;
  logic [WORD_W-1:0] packet_word;
  logic [CW_BODY_W-1:0] nak_body;
  logic [CW_BODY_W-1:0] ack_body;
  logic [CW_BODY_W-1:0] end_body;
  logic [CW_BODY_W-1:0] replay_end_body;
  logic [WORD_W-1:0] nak_word;
  logic [WORD_W-1:0] ack_word;
  logic [WORD_W-1:0] fc_word;
  logic [WORD_W-1:0] end_word;
  logic [WORD_W-1:0] replay_end_word;
  logic [CRC16_W-1:0] charge_check;
  logic [CW_BODY_W-1:0] charge_body;
  logic [WORD_W-1:0] start_word;
  logic [WORD_W-1:0] replay_start_word;
  logic [WORD_W-1:0] charge_word;
  logic free_start;
  logic free_replay_start;
  logic free_charge;
  logic free_credit;  // one of the three goes
  logic [WORD_W-1:0] credit_word;
  logic free_ctrl;
  logic [WORD_W-1:0] free_word;

  // CONTROL WORD BODIES
  always_comb begin
    nak_body = '0;
    nak_body[BODY_SEQ_LSB+:LSEQ_W] = ack_seq;
    nak_body[BODY_BUSY_BIT] = nak_busy;

    ack_body = '0;
    ack_body[BODY_SEQ_LSB+:LSEQ_W] = ack_seq;
    if (cw_head_valid && cw_head_type == CW_CREDIT) begin
      ack_body[BODY_CRVALID_BIT] = 1'b1;
      ack_body[BODY_CREDIT_LSB+:CRED_W] = cw_head_body[BODY_CREDIT_LSB+:CRED_W];
    end

    end_body = '0;
    end_body[BODY_SEQ_LSB+:LSEQ_W] = next_seq;
    if (!pkt_bad) end_body[BODY_CRC32_LSB+:CRC32_W] = pkt_crc;

    replay_end_body = '0;
    replay_end_body[BODY_SEQ_LSB+:LSEQ_W] = rp_seq;
    replay_end_body[BODY_CRC32_LSB+:CRC32_W] = rp_crc;
  end

  assign nak_word = control_word(CW_NAK, nak_body);
  assign ack_word = control_word(CW_ACK, ack_body);
  assign fc_word = control_word(cw_head_type, cw_head_body);
  assign end_word = control_word(pkt_bad ? CW_END_NULL : CW_END, end_body);
  assign replay_end_word = control_word(CW_END, replay_end_body);

  // PACKET WORD OF A FREE SLOT
  // In a slot that no control word takes, on a live link, the packet word follows from flops
  // alone, so it is chosen before the control words are known.
  always_comb begin
    packet_data = 1'b0;
    packet_word = IDLE_WORD;

    if (sk_valid && tx_words) begin
      packet_data = 1'b1;
      packet_word = sk_data;
    end else if (tx_end) begin
      packet_word = end_word;
    end else if (rb_pop_ready) begin
      packet_data = 1'b1;
      packet_word = rb_head_data;
    end else if (rp_end_ready) begin
      packet_word = replay_end_word;
    end
  end

  always_comb begin
    charge_body = '0;
    charge_body[BODY_CHARGE_LSB+:CRED_W] = tx_charge;
  end

  assign charge_check = crc16_data_part({CW_TYPE_W'(0), charge_body});

  always_comb begin
    start_word = {START_CHECK ^ charge_check ^ next_seq_check, CW_START, charge_body};
    start_word[BODY_SEQ_LSB+:LSEQ_W] = next_seq;
    replay_start_word = {START_CHECK ^ charge_check ^ rp_seq_check, CW_START, charge_body};
    replay_start_word[BODY_SEQ_LSB+:LSEQ_W] = rp_seq;
    charge_word = {CHARGE_CHECK ^ charge_check, CW_CHARGE, charge_body};
  end

  // FREE SLOT
  // START, CHARGE and the packet word as they are decided for a slot that no control word
  // takes on a live link. All three decisions need such a slot, so the word of the slot is
  // formed before NAK, ACK and the link state are known, and these select last.
  assign free_start = tx_idle && !seq_restart && !rp_busy_live && !rb_broken &&
      sk_valid && head_sop && !charge_valid && (cred_t'(head_cells) <= tx_room);
  assign free_replay_start = rp_start_ready && !seq_restart;
  assign free_charge = !seq_restart && tx_idle &&
      (rp_charging || (charge_tick && credit_wait_live));

  // The three credit words share their charge field, so only their sequence, type and check
  // bits wait on which of them goes.
  assign free_credit = free_start || free_replay_start || free_charge;

  always_comb begin
    if (free_start) credit_word = start_word;
    else if (free_replay_start) credit_word = replay_start_word;
    else credit_word = charge_word;
  end

  assign free_ctrl = free_credit || !packet_data;
  assign free_word = free_credit ? credit_word : packet_word;

  // OUTPUT REGISTER
  // Below NAK and ACK a flow-control word goes whenever one waits
  always_ff @(posedge clk) begin
    if (srst || retrain_hold) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= IDLE_WORD;
    end else if (send_nak) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= nak_word;
    end else if (send_ack) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= ack_word;
    end else if (cw_head_valid) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= fc_word;
    end else if (!on_line) begin
      tx_ctrl_o <= 1'b1;
      tx_data_o <= IDLE_WORD;
    end else begin
      tx_ctrl_o <= free_ctrl;
      tx_data_o <= free_word;
    end
  end

endmodule
