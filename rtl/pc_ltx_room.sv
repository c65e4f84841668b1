// Credit and replay-word rooms that the link transmitter offers to the output queues.
module pc_ltx_room
  import pc_pkg::*;
#(
    parameter int PTR_W = REPLAY_W + 1
) (
    input logic clk,
    input logic srst,

    // ARRIVING AND HELD WORDS
    input logic sk_push,
    input logic pkt_sop,
    input pkt_cells_t pkt_cells,
    input plen_t arrive_len,  // length field of the arriving word
    input logic take,
    input logic head_sop,
    input plen_t in_len,  // length field of the skid head
    input logic [PTR_W-1:0] resv_ptr,
    input logic [PTR_W-1:0] retire_ptr,

    // CHARGES
    input cred_t tx_room,
    input logic charge_valid,
    input pkt_cells_t charge_cells,
    input logic rp_send_start,
    input logic rp_waiting,
    input pkt_cells_t rp_cells,

    output cred_t room_cells,
    output logic [PTR_W-1:0] room_words
);

  localparam int OWN_W = PKT_CELLS_W + 2;  // cells held here, at most a few packets

  // ROOMS OFFERED TO THE OUTPUT QUEUES
  // Both rooms are registered and leave out everything this unit holds or may spend that the
  // credit room and the replay pointers do not show yet: the header in the skid, a replayed
  // header waiting for its START and the charge on its way to flow control. They are formed
  // from flops, and a header arriving from the output only selects. Credits and ACKs may lag.
  //
  // The cells of a new packet are counted from its arrival until flow control has its charge.
  // The count gives them back on the registered charge rather than at START, and the held
  // words give back a header on a registered copy of its take, so that neither count waits
  // on the decisions of the cycle.
  logic [OWN_W-1:0] queued_cells;  // arrived headers whose charge the room does not show
  logic [OWN_W-1:0] own_cells;
  logic [PTR_W-1:0] held_words;  // still counts the header taken in the last cycle
  logic [PTR_W-1:0] taken_words;  // words of that header
  logic [PTR_W-1:0] own_words;
  logic [PTR_W-1:0] head_words;
  logic arrive_sop;
  logic [PTR_W-1:0] arrive_words;
  logic charge_replay;  // the charge on its way belongs to a replayed START
  logic charge_new;
  logic [OWN_W:0] low_cells;  // low bits of the room less the own cells, sign on top
  logic [OWN_W:0] low_cells_arrive;
  logic [CRED_W-OWN_W-1:0] high_room;
  logic [CRED_W-OWN_W-1:0] high_room_less;
  logic high_room_zero;
  logic [PTR_W:0] spare_words;
  logic [PTR_W:0] spare_words_arrive;

  assign arrive_sop   = sk_push && pkt_sop;
  assign arrive_words = PTR_W'(arrive_len) + PTR_W'(1);
  assign head_words   = PTR_W'(in_len) + PTR_W'(1);
  assign charge_new   = charge_valid && !charge_replay;

  always_ff @(posedge clk) begin
    if (srst) charge_replay <= 1'b0;
    else charge_replay <= rp_send_start;
  end

  always_ff @(posedge clk) begin
    if (srst) begin
      queued_cells <= '0;
      held_words   <= '0;
      taken_words  <= '0;
    end else begin
      queued_cells <= queued_cells + (arrive_sop ? OWN_W'(pkt_cells) : '0) -
          (charge_new ? OWN_W'(charge_cells) : '0);
      held_words <= held_words + (arrive_sop ? arrive_words : '0) - taken_words;
      taken_words <= (take && head_sop) ? head_words : '0;
    end
  end

  assign own_cells = queued_cells + (charge_replay ? OWN_W'(charge_cells) : '0) +
      (rp_waiting ? OWN_W'(rp_cells) : '0);
  assign own_words = (resv_ptr - retire_ptr) + held_words - taken_words;

  // The own cells stay below 2 ** OWN_W, so only the low bits of the credit room are
  // subtracted, and the high bits take the borrow from a decrement formed beside it.
  assign high_room = tx_room[CRED_W-1:OWN_W];
  assign high_room_less = high_room - (CRED_W - OWN_W)'(1);
  assign high_room_zero = high_room == '0;
  assign low_cells = {1'b0, tx_room[OWN_W-1:0]} - {1'b0, own_cells};
  assign low_cells_arrive = {1'b0, tx_room[OWN_W-1:0]} - {1'b0, own_cells} -
      (OWN_W + 1)'(pkt_cells);

  function automatic cred_t room_of(input logic [OWN_W:0] low);
    if (!low[OWN_W]) return {high_room, low[OWN_W-1:0]};
    if (high_room_zero) return '0;
    return {high_room_less, low[OWN_W-1:0]};
  endfunction

  // The word room is one subtraction of every term, and its sign bit clamps it at zero
  assign spare_words = (PTR_W + 1)'(REPLAY_WORDS) - {1'b0, own_words};
  assign spare_words_arrive = (PTR_W + 1)'(REPLAY_WORDS) - {1'b0, own_words} - {1'b0, arrive_words};

  always_ff @(posedge clk) begin
    if (srst) begin
      room_cells <= '0;
      room_words <= '0;
    end else begin
      if (arrive_sop) begin
        room_cells <= room_of(low_cells_arrive);
        room_words <= spare_words_arrive[PTR_W] ? '0 : spare_words_arrive[PTR_W-1:0];
      end else begin
        room_cells <= room_of(low_cells);
        room_words <= spare_words[PTR_W] ? '0 : spare_words[PTR_W-1:0];
      end
    end
  end

endmodule
