// Packet word stream from the output queues to the link transmitter.
interface pc_txpkt_if;
  import pc_pkg::*;

  cred_t room_cells;  // credits available for a new packet
  logic [REPLAY_W:0] room_words;  // free replay buffer words
  logic valid;
  logic ready;
  logic [WORD_W-1:0] data;
  logic sop;  // header word
  pkt_cells_t cells;  // with sop
  logic eop;  // last payload word
  logic bad;  // with eop, the packet is nullified
  logic [CRC32_W-1:0] crc;  // with eop

  modport outq(
      input room_cells,
      input room_words,
      output valid,
      input ready,
      output data,
      output sop,
      output cells,
      output eop,
      output bad,
      output crc
  );

  modport ltx(
      output room_cells,
      output room_words,
      input valid,
      output ready,
      input data,
      input sop,
      input cells,
      input eop,
      input bad,
      input crc
  );

  modport mon(
      input room_cells,
      input room_words,
      input valid,
      input ready,
      input data,
      input sop,
      input cells,
      input eop,
      input bad,
      input crc
  );
endinterface
