// Simulation model of the RM_IHPSG13_2P_512x8_c2_bm_bist two-port SRAM macro.
module RM_IHPSG13_2P_512x8_c2_bm_bist (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    A_BM,
    A_BIST_CLK,
    A_BIST_EN,
    A_BIST_MEN,
    A_BIST_WEN,
    A_BIST_REN,
    A_BIST_ADDR,
    A_BIST_DIN,
    A_BIST_BM,
    B_CLK,
    B_MEN,
    B_WEN,
    B_REN,
    B_ADDR,
    B_DIN,
    B_DLY,
    B_DOUT,
    B_BM,
    B_BIST_CLK,
    B_BIST_EN,
    B_BIST_MEN,
    B_BIST_WEN,
    B_BIST_REN,
    B_BIST_ADDR,
    B_BIST_DIN,
    B_BIST_BM
);

  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [8:0] A_ADDR;
  input [7:0] A_DIN;
  input A_DLY;
  output [7:0] A_DOUT;
  input [7:0] A_BM;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [8:0] A_BIST_ADDR;
  input [7:0] A_BIST_DIN;
  input [7:0] A_BIST_BM;
  input B_CLK;
  input B_MEN;
  input B_WEN;
  input B_REN;
  input [8:0] B_ADDR;
  input [7:0] B_DIN;
  input B_DLY;
  output [7:0] B_DOUT;
  input [7:0] B_BM;
  input B_BIST_CLK;
  input B_BIST_EN;
  input B_BIST_MEN;
  input B_BIST_WEN;
  input B_BIST_REN;
  input [8:0] B_BIST_ADDR;
  input [7:0] B_BIST_DIN;
  input [7:0] B_BIST_BM;

  pc_sram_2p_model #(
      .ADDR_W(9),
      .DATA_W(8)
  ) u_core (
      .a_clk(A_CLK),
      .a_men(A_MEN),
      .a_wen(A_WEN),
      .a_ren(A_REN),
      .a_addr(A_ADDR),
      .a_din(A_DIN),
      .a_dly(A_DLY),
      .a_dout(A_DOUT),
      .a_bm(A_BM),
      .a_bist_clk(A_BIST_CLK),
      .a_bist_en(A_BIST_EN),
      .a_bist_men(A_BIST_MEN),
      .a_bist_wen(A_BIST_WEN),
      .a_bist_ren(A_BIST_REN),
      .a_bist_addr(A_BIST_ADDR),
      .a_bist_din(A_BIST_DIN),
      .a_bist_bm(A_BIST_BM),
      .b_clk(B_CLK),
      .b_men(B_MEN),
      .b_wen(B_WEN),
      .b_ren(B_REN),
      .b_addr(B_ADDR),
      .b_din(B_DIN),
      .b_dly(B_DLY),
      .b_dout(B_DOUT),
      .b_bm(B_BM),
      .b_bist_clk(B_BIST_CLK),
      .b_bist_en(B_BIST_EN),
      .b_bist_men(B_BIST_MEN),
      .b_bist_wen(B_BIST_WEN),
      .b_bist_ren(B_BIST_REN),
      .b_bist_addr(B_BIST_ADDR),
      .b_bist_din(B_BIST_DIN),
      .b_bist_bm(B_BIST_BM)
  );

  function automatic void flip_bit(input int address, input int bit_index);
    u_core.flip_bit(address, bit_index);
  endfunction

endmodule
