// Link receiver: word checks, packet framing, link sequence and ACK/NAK requests.
module pc_lrx
  import pc_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [WORD_W-1:0] rx_data_i,
    input logic rx_ctrl_i,
    input logic rx_valid_i,
    pc_cfg_if.unit cfg,
    pc_fclink_if.lrx link,
    pc_linkctl_if.lrx ctl,
    pc_rxpkt_if.lrx pkt,
    pc_stat_if.lrx stat,
    pc_err_if.src err
);

  import pc_crc_pkg::*;

  // CHIP RESET
  // Every reset of the unit comes from this flop, so the unit leaves reset a cycle after rst_n
  // rises.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  localparam int COUNT_W = PLEN_W + 1;
  localparam int TIMER_W = 16;

  typedef enum logic [1:0] {
    RX_IDLE,  // between packets
    RX_HDR,   // START taken, header next
    RX_PAY,   // header forwarded, payload words
    RX_SKIP   // rest of a discarded packet
  } rx_state_e;

  logic srst;
  assign srst = !rst_n_q || cfg.port_rst[PORT];

  // INPUT REGISTER
  logic in_valid;
  logic in_ctrl;
  logic [WORD_W-1:0] in_data;

  always_ff @(posedge clk) begin
    if (srst) in_valid <= 1'b0;
    else in_valid <= rx_valid_i;
  end

  always_ff @(posedge clk) begin
    in_ctrl <= rx_ctrl_i;
    in_data <= rx_data_i;
  end

  // CRC CHECK AND ROUTE CONSUMPTION
  route_t fwd_route;
  logic [CRC16_DATA_W-1:0] fwd_body;
  logic in_crc_ok;

  assign fwd_route = {TURN_W'(0), in_data[ROUTE_W-1:TURN_W]};
  assign fwd_body  = {in_data[CRC16_DATA_W-1:ROUTE_W], fwd_route};
  assign in_crc_ok = (crc16(in_data[CRC16_DATA_W-1:0]) ^ (in_ctrl ? CTRL_CRC16_XOR : '0)) ==
      in_data[WORD_W-1:CRC16_DATA_W];

  logic word_valid;
  logic word_ctrl;
  logic word_crc_ok;
  logic [WORD_W-1:0] word_data;
  logic [CRC32_W-1:0] word_crc_part;  // the word's share of the payload CRC-32
  header_t word_fwd_hdr;

  logic word_up;  // phy_link_up_i was high in the word's cycle on rx_data_i

  always_ff @(posedge clk) begin
    if (srst) word_valid <= 1'b0;
    else word_valid <= in_valid;
  end

  // Flow control registers phy_link_up_i at the edge that fills the input register, so its flop
  // is the link state of the word in in_data and travels with it from here.
  always_ff @(posedge clk) begin
    if (srst) word_up <= 1'b0;
    else word_up <= link.phy_up;
  end

  always_ff @(posedge clk) begin
    word_ctrl <= in_ctrl;
    word_crc_ok <= in_crc_ok;
    word_data <= in_data;
    word_crc_part <= crc32_data_part(in_data);
    word_fwd_hdr <= {crc16(fwd_body), fwd_body};
  end

  // WORD DECODE
  plen_t word_len;
  route_t word_route;
  cw_type_e word_type;
  logic [CW_BODY_W-1:0] word_body;
  lseq_t word_seq;
  lseq_t seq_delta;
  logic cw_good;
  logic word_live;  // the word counts
  logic type_known;
  logic is_data;
  logic is_start;
  logic is_end;
  logic is_null;
  logic is_charge;
  logic is_pass;
  logic packet_ok;

  assign word_len = word_data[ROUTE_W+:PLEN_W];
  assign word_route = word_data[ROUTE_W-1:0];
  assign word_type = cw_type_e'(word_data[CW_BODY_W+:CW_TYPE_W]);
  assign word_body = word_data[CW_BODY_W-1:0];
  assign word_seq = word_body[BODY_SEQ_LSB+:LSEQ_W];
  assign type_known = (word_type <= CW_CHARGE);
  assign word_live = word_valid && word_up && !link.retrain;
  assign cw_good = word_valid && word_ctrl && word_crc_ok && type_known;
  assign is_data = word_valid && !word_ctrl;
  assign is_start = cw_good && (word_type == CW_START);
  assign is_end = cw_good && (word_type == CW_END);
  assign is_null = cw_good && (word_type == CW_END_NULL);
  assign is_charge = cw_good && (word_type == CW_CHARGE);
  assign is_pass = cw_good && (word_type inside {CW_ACK, CW_NAK, CW_CREDIT, CW_XOFF,
                                                        CW_XON, CW_INIT, CW_CHARGE});
  assign packet_ok = link.link_up;

  // PACKET STATE
  rx_state_e state;
  rx_state_e state_next;
  lseq_t expected_seq;
  plen_t pkt_len;
  logic [COUNT_W-1:0] pkt_count;
  logic [CRC32_W-1:0] crc_state;
  cred_t start_charge;
  logic resp_expect;
  logic nak_mode;

  logic refused;
  logic emit_hdr;
  logic emit_data;
  logic emit_end;
  logic end_bad;
  logic open_pkt;
  logic advance;
  logic owe_ack;
  logic owe_nak;
  logic leave_nak;
  logic discard;  // a START whose packet is not committed
  logic discard_pair;  // a second such START in the same word
  err_e err_code;

  // A packet opens only with the expected sequence, which holds until it closes
  assign seq_delta = word_seq - expected_seq;
  // Only the packet whose header went out last cycle can still be in RX_PAY here
  assign refused   = resp_expect && !(pkt.hdr_resp_valid && pkt.hdr_accept) && (state == RX_PAY);

  always_comb begin
    rx_state_e current;

    state_next = state;
    emit_hdr = 1'b0;
    emit_data = 1'b0;
    emit_end = 1'b0;
    end_bad = 1'b0;
    open_pkt = 1'b0;
    advance = 1'b0;
    owe_ack = 1'b0;
    owe_nak = 1'b0;
    leave_nak = 1'b0;
    discard = 1'b0;
    discard_pair = 1'b0;
    err_code = ERR_NONE;

    // A refused header turns the rest of its packet into a discard
    current = state;
    if (refused) begin
      current = RX_SKIP;
      state_next = RX_SKIP;
      owe_nak = 1'b1;
      discard = 1'b1;
    end

    // Control words that fail their checks are dropped
    if (word_live && word_ctrl && !word_crc_ok) begin
      err_code = ERR_CW_CRC;
    end else if (word_live && word_ctrl && !type_known) begin
      err_code = ERR_CW_TYPE;
    end

    if (!packet_ok) begin
      // LINK DOWN
      if (current == RX_PAY) begin
        emit_end = 1'b1;
        end_bad  = 1'b1;
      end
      if (current == RX_HDR) discard = 1'b1;
      state_next = RX_IDLE;

    end else if (is_data) begin
      // DATA WORDS
      unique case (current)
        RX_IDLE: begin
          err_code = ERR_FRAMING;
          owe_nak = 1'b1;
          state_next = RX_SKIP;
        end
        RX_HDR: begin
          if (!word_crc_ok) begin
            err_code = ERR_HDR_CRC;
            owe_nak = 1'b1;
            discard = 1'b1;
            state_next = RX_SKIP;
          end else if (word_len == '0 || word_len > PLEN_W'(MAX_PLEN)) begin
            err_code = ERR_FRAMING;
            owe_nak = 1'b1;
            discard = 1'b1;
            state_next = RX_SKIP;
          end else begin
            emit_hdr   = 1'b1;
            state_next = RX_PAY;
          end
        end
        RX_PAY: begin
          if (pkt_count == COUNT_W'(pkt_len)) begin
            err_code = ERR_FRAMING;
            owe_nak = 1'b1;
            emit_end = 1'b1;
            end_bad = 1'b1;
            state_next = RX_SKIP;
          end else begin
            emit_data = 1'b1;
          end
        end
        default: ;
      endcase

    end else if (is_start) begin
      // START, closing an open packet first
      if (current inside {RX_HDR, RX_PAY}) begin
        err_code = ERR_FRAMING;
        owe_nak  = 1'b1;
        discard  = current == RX_HDR;
        if (current == RX_PAY) begin
          emit_end = 1'b1;
          end_bad  = 1'b1;
        end
      end

      if (seq_delta == '0) begin
        open_pkt   = 1'b1;
        leave_nak  = 1'b1;
        state_next = RX_HDR;
      end else if (!seq_delta[LSEQ_W-1]) begin
        // Ahead of the expected sequence, NAKed once until the expected START arrives
        discard_pair = discard;
        discard = 1'b1;
        state_next = RX_SKIP;
        if (!nak_mode && !owe_nak) begin
          err_code = ERR_SEQ_GAP;
          owe_nak  = 1'b1;
        end
      end else begin
        discard_pair = discard;
        discard = 1'b1;
        owe_ack = 1'b1;
        state_next = RX_SKIP;
        if (err_code == ERR_NONE) err_code = ERR_SEQ_DUP;
      end

    end else if (is_end || is_null) begin
      // END AND END_NULL, each carrying the sequence of the packet it ends
      state_next = RX_IDLE;
      unique case (current)
        RX_IDLE: begin
          err_code = ERR_FRAMING;
          owe_nak  = 1'b1;
        end
        RX_HDR: begin
          err_code = ERR_FRAMING;
          owe_nak  = 1'b1;
          discard  = 1'b1;
        end
        RX_PAY: begin
          emit_end = 1'b1;
          if (seq_delta != '0) begin
            err_code = ERR_FRAMING;
            owe_nak  = 1'b1;
            end_bad  = 1'b1;
          end else if (is_null) begin
            end_bad = 1'b1;
          end else if (pkt_count != COUNT_W'(pkt_len)) begin
            err_code = ERR_FRAMING;
            owe_nak  = 1'b1;
            end_bad  = 1'b1;
          end else if ((crc_state ^ CRC32_XOROUT) != word_body[BODY_CRC32_LSB+:CRC32_W]) begin
            err_code = ERR_PAY_CRC;
            owe_nak  = 1'b1;
            end_bad  = 1'b1;
          end else begin
            advance = 1'b1;
            owe_ack = 1'b1;
          end
        end
        default: ;
      endcase

    end else if (is_charge && current inside {RX_HDR, RX_PAY}) begin
      // CHARGE is sent between packets only, so the END of this one was lost
      err_code = ERR_FRAMING;
      owe_nak = 1'b1;
      discard = current == RX_HDR;
      state_next = RX_SKIP;
      if (current == RX_PAY) begin
        emit_end = 1'b1;
        end_bad  = 1'b1;
      end
    end

    // Discarding lasts until a START with sequence E, whatever else arrives
    if (packet_ok && !open_pkt && (owe_nak || nak_mode)) state_next = RX_SKIP;
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      state <= RX_IDLE;
      expected_seq <= '0;
      resp_expect <= 1'b0;
    end else begin
      state <= state_next;
      if (link.seq_restart) begin
        state <= RX_IDLE;
        expected_seq <= '0;
      end else if (advance) begin
        expected_seq <= expected_seq + LSEQ_W'(1);
      end
      resp_expect <= pkt.hdr_valid;
    end
  end

  // Packet bookkeeping is datapath and is rewritten by every START and header
  always_ff @(posedge clk) begin
    if (open_pkt) start_charge <= word_body[BODY_CHARGE_LSB+:CRED_W];
    if (emit_hdr) begin
      pkt_len   <= word_len;
      pkt_count <= '0;
      crc_state <= CRC32_INIT;
    end else if (emit_data) begin
      pkt_count <= pkt_count + COUNT_W'(1);
      crc_state <= crc32_state_part(crc_state) ^ word_crc_part;
    end
  end

  // ACK AND NAK REQUESTS
  logic ack_req;
  logic nak_req;
  logic nak_busy;  // the NAK owed is for a refusal by the isolation queue bound
  logic [TIMER_W-1:0] nak_timer;
  logic nak_again;
  logic nak_renew;
  logic nak_done;  // the NAK owed was reported sent with its busy bit

  // The NAK is owed again when the expected START does not follow in time
  assign nak_again = nak_mode && !nak_req && nak_timer >= cfg.ack_timeout;
  assign nak_renew = nak_again && !leave_nak;
  assign nak_done  = nak_req && ctl.nak_sent && ctl.sent_busy == nak_busy;

  always_ff @(posedge clk) begin
    if (srst || link.seq_restart) begin
      ack_req   <= 1'b0;
      nak_req   <= 1'b0;
      nak_busy  <= 1'b0;
      nak_mode  <= 1'b0;
      nak_timer <= '0;
    end else begin
      // An ACK owed beside a NAK is dropped, because the NAK carries the same E. The sent report
      // is a cycle late, so E may have moved past the E that the NAK carried, and the ACK is
      // then owed again. An ACK report clears only a request whose value is unchanged.
      if (owe_nak || nak_renew || (nak_req && !nak_done)) ack_req <= 1'b0;
      else if (owe_ack || (nak_done && ctl.sent_seq != expected_seq)) ack_req <= 1'b1;
      else if (ctl.ack_sent && ctl.sent_seq == expected_seq) ack_req <= 1'b0;

      // A START with sequence E ends the discarding, but a NAK owed by the same word or still
      // waiting for its gap goes out. A link that goes down drops both, because the bring-up
      // with resume replays from U anyway.
      if (!link.link_up) begin
        nak_mode <= 1'b0;
        nak_req  <= 1'b0;
      end else if (owe_nak) begin
        nak_mode <= !leave_nak;
        nak_req  <= 1'b1;
        nak_busy <= refused && pkt.hdr_resp_valid && pkt.hdr_busy;
      end else begin
        if (leave_nak) nak_mode <= 1'b0;
        if (nak_done) begin
          nak_req <= 1'b0;
        end else if (nak_renew) begin
          nak_req <= 1'b1;
        end
      end

      if (!nak_mode || nak_req || owe_nak) nak_timer <= '0;
      else nak_timer <= nak_timer + TIMER_W'(1);
    end
  end

  assign ctl.ack_seq  = expected_seq;
  assign ctl.ack_req  = ack_req;
  assign ctl.nak_req  = nak_req;
  assign ctl.nak_busy = nak_busy;

  // PACKET OUTPUTS
  always_ff @(posedge clk) begin
    if (srst) begin
      pkt.hdr_valid   <= 1'b0;
      pkt.data_valid  <= 1'b0;
      pkt.end_valid   <= 1'b0;
      ctl.start_valid <= 1'b0;
    end else begin
      pkt.hdr_valid   <= emit_hdr;
      pkt.data_valid  <= emit_data;
      pkt.end_valid   <= emit_end;
      ctl.start_valid <= emit_hdr;
    end
  end

  always_ff @(posedge clk) begin
    pkt.hdr <= word_fwd_hdr;
    pkt.route_in <= word_route;
    pkt.out_port <= word_route[TURN_W-1:0];
    pkt.data <= word_data;
    pkt.end_bad <= end_bad;
    pkt.end_crc <= word_body[BODY_CRC32_LSB+:CRC32_W];
    ctl.start_charge <= start_charge;
    ctl.start_cells <= cells_of(word_len);
  end

  // DECODED CONTROL WORDS
  always_ff @(posedge clk) begin
    if (srst) ctl.cw_valid <= 1'b0;
    else ctl.cw_valid <= is_pass && word_live;
  end

  always_ff @(posedge clk) begin
    ctl.cw_type <= word_type;
    ctl.cw_body <= word_body;
  end

  // STATISTICS AND ERRORS
  // The counter takes one discard a cycle, so the second of a pair waits a cycle. A pair needs
  // RX_HDR or a refusal, and neither can follow a cycle that leaves a carry, so one bit is enough.
  logic discard_carry;

  always_ff @(posedge clk) begin
    if (srst) begin
      stat.rx_pkt <= 1'b0;
      stat.rx_discard <= 1'b0;
      discard_carry <= 1'b0;
      err.ev.valid <= 1'b0;
    end else begin
      stat.rx_pkt <= resp_expect && pkt.hdr_resp_valid && pkt.hdr_accept;
      stat.rx_discard <= discard || discard_carry;
      discard_carry <= discard && (discard_pair || discard_carry);
      err.ev.valid <= (err_code != ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    stat.rx_len <= pkt_len;
    err.ev.code <= err_code;
    err.ev.unit <= UNIT_LRX;
    err.ev.addr <= ERR_ADDR_W'(is_start ? word_seq : expected_seq);
    err.ev.syndrome <= '0;
  end

endmodule
