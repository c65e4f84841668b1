// CRC-16 of headers and control words, and the payload CRC-32 one word at a time.
package pc_crc_pkg;

  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [15:0] CRC16_INIT = 16'hFFFF;
  localparam logic [15:0] CTRL_CRC16_XOR = 16'hFFFF;  // control words invert the check field
  localparam logic [31:0] CRC32_POLY_REFL = 32'hEDB88320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFFFFFF;
  localparam logic [31:0] CRC32_XOROUT = 32'hFFFFFFFF;

  // CRC-16 CCITT, most significant bit first
  function automatic logic [15:0] crc16_byte(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] state;
    state = crc;
    for (int i = 7; i >= 0; i--) begin
      logic feedback;
      feedback = state[15] ^ data[i];
      state = {state[14:0], 1'b0};
      if (feedback) state = state ^ CRC16_POLY;
    end
    return state;
  endfunction

  function automatic logic [15:0] crc16_next48(input logic [15:0] crc, input logic [47:0] data);
    logic [15:0] state;
    state = crc;
    for (int b = 5; b >= 0; b--) begin
      state = crc16_byte(state, data[b*8+:8]);
    end
    return state;
  endfunction

  // Check field of a header, over bits [47:0]
  function automatic logic [15:0] crc16(input logic [47:0] data);
    return crc16_next48(CRC16_INIT, data);
  endfunction

  // Check field of a control word. It differs from a header's in every bit, so a word whose
  // control flag was flipped on the line fails its check.
  function automatic logic [15:0] crc16_ctrl(input logic [47:0] data);
    return crc16(data) ^ CTRL_CRC16_XOR;
  endfunction

  // CRC-32 IEEE 802.3, reflected, least significant bit first
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] state;
    state = crc;
    for (int i = 0; i < 8; i++) begin
      logic feedback;
      feedback = state[0] ^ data[i];
      state = {1'b0, state[31:1]};
      if (feedback) state = state ^ CRC32_POLY_REFL;
    end
    return state;
  endfunction

  // Running state over one payload word, bytes [7:0] first. The value sent
  // in END is the state after the last word XORed with CRC32_XOROUT.
  function automatic logic [31:0] crc32_next64(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] state;
    state = crc;
    for (int b = 0; b < 8; b++) begin
      state = crc32_byte(state, data[b*8+:8]);
    end
    return state;
  endfunction

  // PARITY MATRICES
  // The CRC-32 is linear in its state and data, so each bit of the next state is the parity of
  // a fixed set of state and data bits. The sets are worked out at elaboration from the
  // bit-serial function above. A parity written as a reduction is built as a balanced tree,
  // where the unrolled bit-serial form left a chain of about 25 gates.
  typedef logic [31:0][31:0] crc32_state_rows_t;
  typedef logic [31:0][63:0] crc32_data_rows_t;

  function automatic crc32_state_rows_t crc32_state_rows();
    crc32_state_rows_t rows;
    logic [31:0] column;
    rows = '0;
    for (int j = 0; j < 32; j++) begin
      column = crc32_next64(32'(1) << j, '0);
      for (int i = 0; i < 32; i++) rows[i][j] = column[i];
    end
    return rows;
  endfunction

  function automatic crc32_data_rows_t crc32_data_rows();
    crc32_data_rows_t rows;
    logic [31:0] column;
    rows = '0;
    for (int j = 0; j < 64; j++) begin
      column = crc32_next64('0, 64'(1) << j);
      for (int i = 0; i < 32; i++) rows[i][j] = column[i];
    end
    return rows;
  endfunction

  localparam crc32_state_rows_t CRC32_STATE_ROWS = crc32_state_rows();
  localparam crc32_data_rows_t CRC32_DATA_ROWS = crc32_data_rows();

  // The CRC-32 of a word splits into a part from the state and a part from the data, XORed:
  // crc32_next64(crc, data) == crc32_state_part(crc) ^ crc32_data_part(data).
  function automatic logic [31:0] crc32_state_part(input logic [31:0] crc);
    logic [31:0] part;
    for (int i = 0; i < 32; i++) part[i] = ^(crc & CRC32_STATE_ROWS[i]);
    return part;
  endfunction

  function automatic logic [31:0] crc32_data_part(input logic [63:0] data);
    logic [31:0] part;
    for (int i = 0; i < 32; i++) part[i] = ^(data & CRC32_DATA_ROWS[i]);
    return part;
  endfunction

  // The check field of a control word is linear in the same way:
  // crc16_ctrl(word) == crc16_ctrl('0) ^ crc16_data_part(word).
  typedef logic [15:0][47:0] crc16_data_rows_t;

  function automatic crc16_data_rows_t crc16_data_rows();
    crc16_data_rows_t rows;
    logic [15:0] column;
    rows = '0;
    for (int j = 0; j < 48; j++) begin
      column = crc16_next48('0, 48'(1) << j);
      for (int i = 0; i < 16; i++) rows[i][j] = column[i];
    end
    return rows;
  endfunction

  localparam crc16_data_rows_t CRC16_DATA_ROWS = crc16_data_rows();

  function automatic logic [15:0] crc16_data_part(input logic [47:0] data);
    logic [15:0] part;
    for (int i = 0; i < 16; i++) part[i] = ^(data & CRC16_DATA_ROWS[i]);
    return part;
  endfunction

endpackage
