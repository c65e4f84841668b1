// Traffic counters of one port.
module pc_csr_port
  import pc_pkg::*;
#(
    localparam int NCOUNT  = 8,
    localparam int COUNT_W = 32,
    localparam int NBYTE   = COUNT_W / 8
) (
    input logic clk,
    input logic rst_n,

    // EVENTS
    input logic  rx_pkt,
    input plen_t rx_len,
    input logic  rx_discard,
    input logic  tx_pkt,
    input plen_t tx_len,
    input logic  tx_replay,
    input logic  in_drop,
    input logic  out_drop,

    // WRITE
    input logic [NCOUNT-1:0][NBYTE-1:0] write_bytes,  // byte strobes of one counter at most
    input logic [COUNT_W-1:0] write_data,

    output logic [NCOUNT-1:0][COUNT_W-1:0] count
);

  localparam int RX_PKTS = 0;
  localparam int RX_BYTES = 1;
  localparam int TX_PKTS = 2;
  localparam int TX_BYTES = 3;
  localparam int RX_DISCARDS = 4;
  localparam int IN_DROPS = 5;
  localparam int OUT_DROPS = 6;
  localparam int TX_REPLAYS = 7;
  localparam int BYTES_PER_WORD = 8;
  localparam int NIBBLE_W = 4;
  localparam int NNIBBLE = COUNT_W / NIBBLE_W;
  localparam int INC_W = 12;  // 63 words of 8 bytes at most

  // EVENT REGISTERS
  logic  rx_pkt_q;
  logic  rx_discard_q;
  logic  tx_pkt_q;
  logic  tx_replay_q;
  logic  in_drop_q;
  logic  out_drop_q;
  plen_t rx_len_q;
  plen_t tx_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_pkt_q <= 1'b0;
      rx_discard_q <= 1'b0;
      tx_pkt_q <= 1'b0;
      tx_replay_q <= 1'b0;
      in_drop_q <= 1'b0;
      out_drop_q <= 1'b0;
    end else begin
      rx_pkt_q <= rx_pkt;
      rx_discard_q <= rx_discard;
      tx_pkt_q <= tx_pkt;
      tx_replay_q <= tx_replay;
      in_drop_q <= in_drop;
      out_drop_q <= out_drop;
    end
  end

  always_ff @(posedge clk) begin
    rx_len_q <= rx_len;
    tx_len_q <= tx_len;
  end

  // INCREMENTS
  logic [NCOUNT-1:0][INC_W-1:0] increment;

  always_comb begin
    increment = '0;
    increment[RX_PKTS] = INC_W'(rx_pkt_q);
    increment[RX_BYTES] = rx_pkt_q ? INC_W'(rx_len_q) * INC_W'(BYTES_PER_WORD) : '0;
    increment[TX_PKTS] = INC_W'(tx_pkt_q);
    increment[TX_BYTES] = tx_pkt_q ? INC_W'(tx_len_q) * INC_W'(BYTES_PER_WORD) : '0;
    increment[RX_DISCARDS] = INC_W'(rx_discard_q);
    increment[IN_DROPS] = INC_W'(in_drop_q);
    increment[OUT_DROPS] = INC_W'(out_drop_q);
    increment[TX_REPLAYS] = INC_W'(tx_replay_q);
  end

  // WRITE DATA BY NIBBLE
  logic [NNIBBLE-1:0][NIBBLE_W-1:0] data_nibble;
  logic [NNIBBLE-1:0] data_ones;

  assign data_nibble = write_data;

  always_comb begin
    for (int n = 0; n < NNIBBLE; n++) data_ones[n] = &data_nibble[n];
  end

  // COUNTERS
  // The low nibbles take the increment in an adder. Every nibble above them keeps an all-ones
  // flag in a register, so its carry is an AND of flags instead of a 32-bit carry chain.
  for (genvar i = 0; i < NCOUNT; i++) begin : g_count
    localparam int LOW_NIBBLES = (i == RX_BYTES || i == TX_BYTES) ? 3 : 1;
    localparam int LOW_W = LOW_NIBBLES * NIBBLE_W;

    logic [NNIBBLE-1:0][NIBBLE_W-1:0] value;
    logic [NNIBBLE-1:0][NIBBLE_W-1:0] merged;
    logic [NNIBBLE-1:0][NIBBLE_W-1:0] next;
    logic [NNIBBLE-1:0] ones_q;  // nibble of count[i] is all ones
    logic [NNIBBLE-1:0] merged_ones;
    logic [NNIBBLE-1:LOW_NIBBLES] carry_in;
    logic low_carry;

    assign value = count[i];

    // Write merge
    always_comb begin
      for (int n = 0; n < NNIBBLE; n++) begin
        if (write_bytes[i][n/2]) begin
          merged[n] = data_nibble[n];
          merged_ones[n] = data_ones[n];
        end else begin
          merged[n] = value[n];
          merged_ones[n] = ones_q[n];
        end
      end
    end

    // Low adder
    assign {low_carry, next[LOW_NIBBLES-1:0]} = {1'b0, merged[LOW_NIBBLES-1:0]} +
        (LOW_W + 1)'(increment[i][LOW_W-1:0]);

    // Upper nibbles
    always_comb begin
      for (int n = LOW_NIBBLES; n < NNIBBLE; n++) begin
        logic below_ones;
        below_ones = 1'b1;
        for (int k = LOW_NIBBLES; k < n; k++) below_ones = below_ones && merged_ones[k];
        carry_in[n] = below_ones && low_carry;
      end
    end

    for (genvar n = LOW_NIBBLES; n < NNIBBLE; n++) begin : g_nibble
      assign next[n] = merged[n] + NIBBLE_W'(carry_in[n]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i] <= '0;
        ones_q   <= '0;
      end else begin
        count[i] <= next;
        for (int n = 0; n < NNIBBLE; n++) ones_q[n] <= &next[n];
      end
    end
  end

endmodule
