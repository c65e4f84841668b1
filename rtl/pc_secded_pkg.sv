// Extended Hamming SECDED code parameters shared by the encoder and decoder.
package pc_secded_pkg;

  localparam int MAX_DATA_W = 256;

  // Hamming check bits plus the overall parity bit
  function automatic int check_bits(input int data_w);
    int hamming;
    hamming = 1;
    while ((1 << hamming) < data_w + hamming + 1) hamming++;
    return hamming + 1;
  endfunction

  // Position of data bit in the Hamming codeword, skipping the powers of two
  function automatic int data_position(input int index);
    int position;
    int seen;
    position = 2;
    seen = -1;
    while (seen < index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  // Data bits covered by Hamming check bit
  function automatic logic [MAX_DATA_W-1:0] check_mask(input int data_w, input int check);
    logic [MAX_DATA_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < data_w; i++) begin
      if (((data_position(i) >> check) & 1) != 0) mask[i] = 1'b1;
    end
    return mask;
  endfunction

endpackage
