// SECDED encoder, data in the low bits, Hamming checks above, overall parity on top.
module pc_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int CODE_W = DATA_W + pc_secded_pkg::check_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int HAMMING_W = pc_secded_pkg::check_bits(DATA_W) - 1;

  logic [HAMMING_W-1:0] hamming;

  for (genvar check = 0; check < HAMMING_W; check++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = DATA_W'(pc_secded_pkg::check_mask(DATA_W, check));
    assign hamming[check] = ^(data & MASK);
  end

  assign code = {^{hamming, data}, hamming, data};

endmodule
