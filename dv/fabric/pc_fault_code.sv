// Codewords of the input buffer's cell link and free-list entries, for the fault scenarios.
module pc_fault_code;

  localparam int CellWidth = pc_pkg::IN_CELL_W;
  localparam int CodeWidth = CellWidth + pc_secded_pkg::check_bits(CellWidth);
  localparam int HammingWidth = CodeWidth - CellWidth - 1;

  export "DPI-C" function pc_cell_code;
  export "DPI-C" function pc_cell_back;

  // Cell index low, Hamming checks above, overall parity on top
  function automatic int pc_cell_code(input int index);
    logic [CellWidth-1:0] data;
    logic [HammingWidth-1:0] hamming;
    data = CellWidth'(index);
    for (int c = 0; c < HammingWidth; c++) begin
      hamming[c] = ^(data & CellWidth'(pc_secded_pkg::check_mask(CellWidth, c)));
    end
    return int'({^{hamming, data}, hamming, data});
  endfunction

  // Cell whose link names an owned cell of an input buffer (the cell itself for a first cell),
  // or -1 for a free cell.
  function automatic int pc_cell_back(input int port, input int index);
    logic owned;
    logic [CodeWidth-1:0] back;
    case (port)
      0:
      {owned, back} = {
        g_port[0].u_inq.u_cbuf.u_free.owned[index],
        g_port[0].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      1:
      {owned, back} = {
        g_port[1].u_inq.u_cbuf.u_free.owned[index],
        g_port[1].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      2:
      {owned, back} = {
        g_port[2].u_inq.u_cbuf.u_free.owned[index],
        g_port[2].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      3:
      {owned, back} = {
        g_port[3].u_inq.u_cbuf.u_free.owned[index],
        g_port[3].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      4:
      {owned, back} = {
        g_port[4].u_inq.u_cbuf.u_free.owned[index],
        g_port[4].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      5:
      {owned, back} = {
        g_port[5].u_inq.u_cbuf.u_free.owned[index],
        g_port[5].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      6:
      {owned, back} = {
        g_port[6].u_inq.u_cbuf.u_free.owned[index],
        g_port[6].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
      default:
      {owned, back} = {
        g_port[7].u_inq.u_cbuf.u_free.owned[index],
        g_port[7].u_inq.u_cbuf.u_tag.g_flop.memory[index]
      };
    endcase
    // The tag holds its SECDED code, with the cell in the low bits.
    return owned ? int'(back[CellWidth-1:0]) : -1;
  endfunction

endmodule

bind pc_switch pc_fault_code u_fault_code ();
