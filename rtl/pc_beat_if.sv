// One 128-bit crossbar port, an input into the crossbar or the crossbar into an output.
interface pc_beat_if;
  import pc_pkg::*;

  logic valid;
  logic ready;  // input side only, the output side is always ready
  logic [ROW_W-1:0] data;  // header beat: header in [63:0]
  logic [ROW_WORDS-1:0] wmask;  // payload words present in the row
  logic sop;  // header beat
  logic eop;  // last beat of the packet
  logic bad;  // with eop
  logic [CRC32_W-1:0] crc;  // with eop
  port_t port;  // input side: destination output, output side: source input
  oq_t oq;  // output side: output queue from the grant

  modport src(
      output valid,
      input ready,
      output data,
      output wmask,
      output sop,
      output eop,
      output bad,
      output crc,
      output port,
      output oq
  );

  modport dst(
      input valid,
      output ready,
      input data,
      input wmask,
      input sop,
      input eop,
      input bad,
      input crc,
      input port,
      input oq
  );
endinterface
