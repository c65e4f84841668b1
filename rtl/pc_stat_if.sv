// Per-port traffic events counted by the register block.
interface pc_stat_if;
  import pc_pkg::*;

  logic rx_pkt;  // packet accepted by the receiver
  plen_t rx_len;
  logic rx_discard;  // packet discarded by the receiver
  logic tx_pkt;  // packet ended on the link, END or END_NULL
  plen_t tx_len;
  logic tx_replay;  // replay started
  logic in_drop;  // packet dropped by the input queues
  logic out_drop;  // packet dropped by the output queues
  logic link_up;  // INIT exchange complete
  logic [NSAQ-1:0] in_saq_valid;  // input isolation entries in use
  logic [NSAQ-1:0] out_saq_valid;  // output isolation entries in use

  modport lrx(output rx_pkt, output rx_len, output rx_discard);

  modport ltx(output tx_pkt, output tx_len, output tx_replay);

  modport inq(output in_drop, output in_saq_valid);

  modport outq(output out_drop, output out_saq_valid);

  modport fc(output link_up);

  modport csr(
      input rx_pkt,
      input rx_len,
      input rx_discard,
      input tx_pkt,
      input tx_len,
      input tx_replay,
      input in_drop,
      input out_drop,
      input link_up,
      input in_saq_valid,
      input out_saq_valid
  );
endinterface
