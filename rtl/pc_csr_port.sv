// Traffic counters of one port.
module pc_csr_port
  import pc_pkg::*;
#(
    localparam int NCOUNT = 8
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
    input logic [NCOUNT-1:0] write_valid,  // one counter at most
    input logic [31:0] write_data,
    input logic [31:0] write_mask,  // byte strobes expanded to bits

    output logic [NCOUNT-1:0][31:0] count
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
  logic [NCOUNT-1:0][31:0] increment;

  always_comb begin
    increment = '0;
    increment[RX_PKTS] = 32'(rx_pkt_q);
    increment[RX_BYTES] = rx_pkt_q ? 32'(rx_len_q) * BYTES_PER_WORD : '0;
    increment[TX_PKTS] = 32'(tx_pkt_q);
    increment[TX_BYTES] = tx_pkt_q ? 32'(tx_len_q) * BYTES_PER_WORD : '0;
    increment[RX_DISCARDS] = 32'(rx_discard_q);
    increment[IN_DROPS] = 32'(in_drop_q);
    increment[OUT_DROPS] = 32'(out_drop_q);
    increment[TX_REPLAYS] = 32'(tx_replay_q);
  end

  // COUNTERS
  // Both sums are formed from registers, so the write strobe only selects between them.
  for (genvar i = 0; i < NCOUNT; i++) begin : g_count
    logic [31:0] written;
    logic [31:0] counted;
    logic [31:0] rewritten;

    assign written   = (count[i] & ~write_mask) | (write_data & write_mask);
    assign counted   = count[i] + increment[i];
    assign rewritten = written + increment[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i] <= '0;
      end else if (write_valid[i]) begin
        count[i] <= rewritten;
      end else begin
        count[i] <= counted;
      end
    end
  end

endmodule
