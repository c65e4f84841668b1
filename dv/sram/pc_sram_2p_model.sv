// Behavioural core of the SG13G2 two-port SRAM macros for simulation.
module pc_sram_2p_model #(
    parameter  int ADDR_W = 9,
    parameter  int DATA_W = 32,
    localparam int DEPTH  = 1 << ADDR_W
) (
    input  logic              a_clk,
    input  logic              a_men,
    input  logic              a_wen,
    input  logic              a_ren,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [DATA_W-1:0] a_din,
    input  logic              a_dly,
    output logic [DATA_W-1:0] a_dout,
    input  logic [DATA_W-1:0] a_bm,
    input  logic              a_bist_clk,
    input  logic              a_bist_en,
    input  logic              a_bist_men,
    input  logic              a_bist_wen,
    input  logic              a_bist_ren,
    input  logic [ADDR_W-1:0] a_bist_addr,
    input  logic [DATA_W-1:0] a_bist_din,
    input  logic [DATA_W-1:0] a_bist_bm,
    input  logic              b_clk,
    input  logic              b_men,
    input  logic              b_wen,
    input  logic              b_ren,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [DATA_W-1:0] b_din,
    input  logic              b_dly,
    output logic [DATA_W-1:0] b_dout,
    input  logic [DATA_W-1:0] b_bm,
    input  logic              b_bist_clk,
    input  logic              b_bist_en,
    input  logic              b_bist_men,
    input  logic              b_bist_wen,
    input  logic              b_bist_ren,
    input  logic [ADDR_W-1:0] b_bist_addr,
    input  logic [DATA_W-1:0] b_bist_din,
    input  logic [DATA_W-1:0] b_bist_bm
);

  logic [DATA_W-1:0] memory[DEPTH];
  int unsigned conflicts;  // same-address accesses with a write, seen by the testbench

  // PORT SELECTION
  logic a_clock;
  logic a_enable;
  logic a_write;
  logic a_read;
  logic [ADDR_W-1:0] a_address;
  logic [DATA_W-1:0] a_data;
  logic [DATA_W-1:0] a_mask;
  logic b_clock;
  logic b_enable;
  logic b_write;
  logic b_read;
  logic [ADDR_W-1:0] b_address;
  logic [DATA_W-1:0] b_data;
  logic [DATA_W-1:0] b_mask;

  assign a_clock = a_bist_en ? a_bist_clk : a_clk;
  assign a_enable = a_bist_en ? a_bist_men : a_men;
  assign a_write = a_enable && (a_bist_en ? a_bist_wen : a_wen);
  assign a_read = a_enable && (a_bist_en ? a_bist_ren : a_ren);
  assign a_address = a_bist_en ? a_bist_addr : a_addr;
  assign a_data = a_bist_en ? a_bist_din : a_din;
  assign a_mask = a_bist_en ? a_bist_bm : a_bm;

  assign b_clock = b_bist_en ? b_bist_clk : b_clk;
  assign b_enable = b_bist_en ? b_bist_men : b_men;
  assign b_write = b_enable && (b_bist_en ? b_bist_wen : b_wen);
  assign b_read = b_enable && (b_bist_en ? b_bist_ren : b_ren);
  assign b_address = b_bist_en ? b_bist_addr : b_addr;
  assign b_data = b_bist_en ? b_bist_din : b_din;
  assign b_mask = b_bist_en ? b_bist_bm : b_bm;

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  // INITIAL CONTENTS
  initial begin
    for (int i = 0; i < DEPTH; i++) memory[i] = random_word();
    a_dout = random_word();
    b_dout = random_word();
    conflicts = 0;
  end

  // Both ports are taken to share an edge when the other clock is high at this one. The
  // macro has no conflict handling, so a read that meets a write of the same word returns
  // random data, and two writes of one word leave it random.
  logic a_meets_b;
  logic b_meets_a;

  assign a_meets_b = b_clock && (a_address == b_address) && (a_write || b_write) && a_enable &&
      b_enable && (a_read || a_write) && (b_read || b_write);
  assign b_meets_a = a_meets_b;

  // PORT A
  always @(posedge a_clock) begin
    logic [DATA_W-1:0] merged;
    merged = (memory[a_address] & ~a_mask) | (a_data & a_mask);
    if (a_write) memory[a_address] <= (a_meets_b && b_write) ? random_word() : merged;
    if (a_read) begin
      if (a_meets_b && !a_write) a_dout <= random_word();
      else a_dout <= a_write ? merged : memory[a_address];
    end
    if (a_meets_b) conflicts <= conflicts + 1;
    if ((a_read || a_write) && a_dly !== 1'b1) $error("%m: A_DLY must be tied to 1");
  end

  // PORT B
  always @(posedge b_clock) begin
    logic [DATA_W-1:0] merged;
    merged = (memory[b_address] & ~b_mask) | (b_data & b_mask);
    if (b_write && !(b_meets_a && a_write && a_clock)) memory[b_address] <= merged;
    if (b_read) begin
      if (b_meets_a && !b_write) b_dout <= random_word();
      else b_dout <= b_write ? merged : memory[b_address];
    end
    if ((b_read || b_write) && b_dly !== 1'b1) $error("%m: B_DLY must be tied to 1");
  end

  // FAULT INJECTION
  export "DPI-C" function pc_sram_flip;

  function automatic void flip_bit(input int address, input int bit_index);
    if (address < 0 || address >= DEPTH || bit_index < 0 || bit_index >= DATA_W) begin
      $error("%m: flip_bit(%0d, %0d) out of range", address, bit_index);
    end else begin
      memory[address][bit_index] = !memory[address][bit_index];
    end
  endfunction

  // The same flip for a caller that reaches the model by its scope. Returns 0, or -1 when the
  // address or bit is out of range.
  function automatic int pc_sram_flip(input int address, input int bit_index);
    if (address < 0 || address >= DEPTH || bit_index < 0 || bit_index >= DATA_W) return -1;
    flip_bit(address, bit_index);
    return 0;
  endfunction

endmodule
