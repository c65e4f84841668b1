package link_tb_pkg;

  // REFERENCE CRCS, written byte-serially and apart from the RTL package
  function automatic logic [15:0] ref_crc16_bytes(input byte unsigned bytes[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (bytes[i]) begin
      crc = crc ^ {bytes[i], 8'h00};
      repeat (8) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [15:0] ref_crc16_48(input logic [47:0] value);
    byte unsigned bytes[$];
    for (int b = 5; b >= 0; b--) bytes.push_back(value[b*8+:8]);
    return ref_crc16_bytes(bytes);
  endfunction

  function automatic logic [31:0] ref_crc32_bytes(input byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFFFFFF;
    foreach (bytes[i]) begin
      crc = crc ^ {24'h0, bytes[i]};
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] ref_crc32_words(input logic [63:0] words[$]);
    byte unsigned bytes[$];
    foreach (words[i]) for (int b = 0; b < 8; b++) bytes.push_back(words[i][b*8+:8]);
    return ref_crc32_bytes(bytes);
  endfunction

  // Control words carry the CRC-16 inverted, unlike headers
  function automatic logic [63:0] make_ctrl(input logic [3:0] cw_type, input logic [43:0] body);
    return {~ref_crc16_48({cw_type, body}), cw_type, body};
  endfunction

  // PACKET AS THE OUTPUT QUEUE OFFERS IT
  class packet;
    int id;
    logic [63:0] hdr;
    logic [63:0] payload[$];
    logic [31:0] crc;
    bit bad;

    function new(int id_value, int len, bit make_bad);
      logic [29:0] route;
      logic [11:0] fseq;
      id = id_value;
      route = {$urandom(), $urandom()};
      fseq = 12'($urandom());
      for (int i = 0; i < len; i++) payload.push_back({$urandom(), $urandom()});
      hdr[47:0] = {fseq, 6'(len), route};
      hdr[63:48] = ref_crc16_48(hdr[47:0]);
      crc = ref_crc32_words(payload);
      bad = make_bad;
      // A nullified packet may carry any trailer CRC
      if (bad && $urandom_range(1, 0) == 1) crc = crc ^ 32'h1;
    endfunction

    function int len();
      return int'(hdr[35:30]);
    endfunction

    function int cells();
      return (len() + 3) / 4;
    endfunction
  endclass

endpackage
