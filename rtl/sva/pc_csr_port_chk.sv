// Counter flag and write strobe checks for pc_csr_port.
module pc_csr_port_chk #(
    parameter int NCOUNT = 8,
    parameter int NNIBBLE = 8,
    parameter int NIBBLE_W = 4,
    parameter int NBYTE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NCOUNT-1:0][NBYTE-1:0] write_bytes,
    input logic [NCOUNT-1:0][NNIBBLE-1:0][NIBBLE_W-1:0] count,
    input logic [NCOUNT-1:0][NNIBBLE-1:0] ones
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WRITES
  logic [NCOUNT-1:0] written;

  always_comb begin
    for (int i = 0; i < NCOUNT; i++) written[i] = |write_bytes[i];
  end

  a_one_counter_written :
  assert property ($onehot0(written));

  // CARRY FLAGS
  for (genvar i = 0; i < NCOUNT; i++) begin : g_count
    for (genvar n = 0; n < NNIBBLE; n++) begin : g_nibble
      a_ones_flag :
      assert property (ones[i][n] == &count[i][n]);
    end
  end

endmodule

bind pc_csr_port pc_csr_port_chk u_pc_csr_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_bytes(write_bytes),
    .count(count),
    .ones({
      g_count[7].ones_q,
      g_count[6].ones_q,
      g_count[5].ones_q,
      g_count[4].ones_q,
      g_count[3].ones_q,
      g_count[2].ones_q,
      g_count[1].ones_q,
      g_count[0].ones_q
    })
);
