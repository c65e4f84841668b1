// SECDED decoder that corrects one bit and flags two.
module pc_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = pc_secded_pkg::check_bits(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] code,
    output logic [ DATA_W-1:0] data,          // corrected
    output logic [CHECK_W-1:0] syndrome,
    output logic               single_error,  // corrected
    output logic               double_error   // uncorrectable
);

  localparam int HAMMING_W = CHECK_W - 1;

  logic [DATA_W-1:0] stored;
  logic [HAMMING_W-1:0] hamming;
  logic parity_error;

  assign stored = code[DATA_W-1:0];

  // SYNDROME
  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = DATA_W'(pc_secded_pkg::check_mask(DATA_W, check));
    assign hamming[check] = code[DATA_W+check] ^ (^(stored & MASK));
  end

  assign parity_error = ^code;
  assign syndrome = {parity_error, hamming};

  // An odd count is taken as one error even when the position lies outside the code.
  assign single_error = parity_error;
  assign double_error = !parity_error && (hamming != '0);

  // CORRECTION
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam int POSITION = pc_secded_pkg::data_position(i);
    assign data[i] = stored[i] ^ (parity_error && (hamming == HAMMING_W'(POSITION)));
  end

endmodule
