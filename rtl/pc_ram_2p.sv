// Two-port RAM wrapper, on SG13G2 SRAM macros above 4,096 bits and on flops below.
module pc_ram_2p #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 144,
    parameter bit MACRO = 1'b0,  // macro even at or below the flop limit
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = MACRO || DEPTH * WIDTH > FLOP_MAX_BITS;

  // MACRO GEOMETRY
  localparam int MACRO_DEPTH = (DEPTH <= 256) ? 256 : 512;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int FULL_W = 32;
  localparam int MAX_COLUMNS = 8;
  localparam int COLUMNS = (WIDTH + FULL_W - 1) / FULL_W;
  localparam int LAST_BITS = WIDTH - (COLUMNS - 1) * FULL_W;
  localparam int LAST_W = (LAST_BITS <= 8) ? 8 : (LAST_BITS <= 16) ? 16 : 32;

  if (USE_MACRO && (DEPTH > 512 || COLUMNS > MAX_COLUMNS)) begin : g_unsupported
    $error("pc_ram_2p: no macro arrangement for %0d x %0d", DEPTH, WIDTH);
  end

  // FLOP ARRAY
  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= memory[rd_addr];
    end
  end

  // MACRO COLUMNS
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    localparam int BASE = column * FULL_W;
    localparam int COLUMN_W = (column == COLUMNS - 1) ? LAST_W : FULL_W;
    localparam int USED_W = (column == COLUMNS - 1) ? LAST_BITS : FULL_W;

    if (USE_MACRO) begin : g_used
      logic [MACRO_AW-1:0] write_address;
      logic [MACRO_AW-1:0] read_address;
      logic [COLUMN_W-1:0] write_column;
      logic [COLUMN_W-1:0] read_column;
      // Port A only writes, and a narrow last column leaves spare bits.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [COLUMN_W-1:0] write_dout;
      logic [COLUMN_W-1:0] read_spare;
      /* verilator lint_on UNUSEDSIGNAL */

      assign write_address = MACRO_AW'(wr_addr);
      assign read_address = MACRO_AW'(rd_addr);
      assign write_column = COLUMN_W'(wr_data[BASE+:USED_W]);
      assign rd_data[BASE+:USED_W] = read_column[USED_W-1:0];
      assign read_spare = read_column;

      // Generate case, not if-else, because Verilator loses the names below under if-else chains.
      case (MACRO_DEPTH * 1000 + COLUMN_W)
        256008: begin : g_sram
          RM_IHPSG13_2P_256x8_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
        256016: begin : g_sram
          RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
        256032: begin : g_sram
          RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
        512008: begin : g_sram
          RM_IHPSG13_2P_512x8_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
        512016: begin : g_sram
          RM_IHPSG13_2P_512x16_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
        512032: begin : g_sram
          RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
              .A_CLK(clk),
              .A_MEN(wr_en),
              .A_WEN(1'b1),
              .A_REN(1'b0),
              .A_ADDR(write_address),
              .A_DIN(write_column),
              .A_DLY(1'b1),
              .A_DOUT(write_dout),
              .A_BM('1),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN('0),
              .A_BIST_BM('0),
              .B_CLK(clk),
              .B_MEN(rd_en),
              .B_WEN(1'b0),
              .B_REN(1'b1),
              .B_ADDR(read_address),
              .B_DIN('0),
              .B_DLY(1'b1),
              .B_DOUT(read_column),
              .B_BM('0),
              .B_BIST_CLK(1'b0),
              .B_BIST_EN(1'b0),
              .B_BIST_MEN(1'b0),
              .B_BIST_WEN(1'b0),
              .B_BIST_REN(1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN('0),
              .B_BIST_BM('0)
          );
        end
      endcase
    end
  end

endmodule
